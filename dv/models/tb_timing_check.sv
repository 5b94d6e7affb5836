// =============================================================================
// tb_timing_check.sv : bank state, timing rules and DQ occupancy
// =============================================================================

class tb_timing_check;

  tb_dram_log log;

  // ===========================================================================
  // Timing values, nCK
  // ===========================================================================
  int         t_rcd;
  int         t_rp;
  int         t_ras;
  int         t_rc;
  int         t_cl;
  int         t_cwl;
  int         t_rrd_s;
  int         t_rrd_l;
  int         t_faw;
  int         t_ccd_s;
  int         t_ccd_l;
  int         t_ccd_l_wr;
  int         t_wr;
  int         t_rtp;
  int         t_rtw;
  int         t_wtr_s;
  int         t_wtr_l;
  int         t_rtrs;
  int         t_rdrd_dr;
  int         t_wrwr_dr;
  int         t_rdwr_dr;
  int         t_wrrd_dr;
  int         t_rfc1;
  int         t_rfcsb;
  int         t_rrefd;
  int         t_rfm;

  // ===========================================================================
  // Bank state
  // ===========================================================================
  bit         open       [NUM_BANKS];
  int         open_row   [NUM_BANKS];
  dram_cmd_t  act_cmd    [NUM_BANKS];
  dram_cmd_t  rd_cmd     [NUM_BANKS];
  dram_cmd_t  wr_cmd     [NUM_BANKS];
  dram_cmd_t  pre_cmd    [NUM_BANKS];
  longint     pre_nck    [NUM_BANKS];
  dram_cmd_t  refsb_cmd  [NUM_BANKS];

  // ===========================================================================
  // Rank and bank group history
  // ===========================================================================
  dram_cmd_t  act_bg     [NUM_RANKS] [NUM_BG];
  dram_cmd_t  rd_bg      [NUM_RANKS] [NUM_BG];
  dram_cmd_t  wr_bg      [NUM_RANKS] [NUM_BG];
  dram_cmd_t  faw_window [NUM_RANKS] [     $];
  dram_cmd_t  refab_cmd  [NUM_RANKS];
  dram_cmd_t  rfm_cmd    [NUM_RANKS];
  dram_cmd_t  refsb_last [NUM_RANKS];

  dq_burst_t  bursts     [        $];

  function new(tb_dram_log log);
    this.log = log;
    set_timing(TIMING_RESET);
  endfunction

  function void set_timing(timing_cfg_t t);
    t_rcd      = int'(t.t_rcd);
    t_rp       = int'(t.t_rp);
    t_ras      = int'(t.t_ras);
    t_rc       = int'(t.t_rc);
    t_cl       = int'(t.t_cl);
    t_cwl      = int'(t.t_cwl);
    t_rrd_s    = int'(t.t_rrd_s);
    t_rrd_l    = int'(t.t_rrd_l);
    t_faw      = int'(t.t_faw);
    t_ccd_s    = int'(t.t_ccd_s);
    t_ccd_l    = int'(t.t_ccd_l);
    t_ccd_l_wr = int'(t.t_ccd_l_wr);
    t_wr       = int'(t.t_wr);
    t_rtp      = int'(t.t_rtp);
    t_rtw      = int'(t.t_rtw);
    t_wtr_s    = int'(t.t_wtr_s);
    t_wtr_l    = int'(t.t_wtr_l);
    t_rtrs     = int'(t.t_rtrs);
    t_rdrd_dr  = int'(t.t_rdrd_dr);
    t_wrwr_dr  = int'(t.t_wrwr_dr);
    t_rdwr_dr  = int'(t.t_rdwr_dr);
    t_wrrd_dr  = int'(t.t_wrrd_dr);
    t_rfc1     = int'(t.t_rfc1);
    t_rfcsb    = int'(t.t_rfcsb);
    t_rrefd    = int'(t.t_rrefd);
    t_rfm      = int'(t.t_rfm);
  endfunction

  // ===========================================================================
  // Rule helpers
  // ===========================================================================
  function void spacing(dram_cmd_t c, dram_cmd_t earlier, int value, string rule);
    if (earlier.valid && c.nck < earlier.nck + value) begin
      log.violation(rule, cmd_text(c), cmd_text(earlier), $sformatf(
                    "%0d < %0d nCK", c.nck - earlier.nck, value));
    end
  endfunction

  // Spacing from a point in time that an earlier command set (implicit precharge)
  function void spacing_from(dram_cmd_t c, dram_cmd_t earlier, longint point, int value,
                             string rule);
    if (earlier.valid && c.nck < point + value) begin
      log.violation(rule, cmd_text(c), cmd_text(earlier), $sformatf(
                    "%0d < %0d nCK from the precharge at nCK %0d", c.nck - point, value, point));
    end
  endfunction

  // Latest command of a rank outside one bank group
  function dram_cmd_t latest_other(dram_cmd_t history[NUM_BG], int bg);
    dram_cmd_t best;
    best.valid = 0;
    for (int g = 0; g < NUM_BG; g++) begin
      if (g != bg && history[g].valid && (!best.valid || history[g].nck > best.nck)) begin
        best = history[g];
      end
    end
    return best;
  endfunction

  function dram_cmd_t latest_any(dram_cmd_t history[NUM_BG]);
    return latest_other(history, -1);
  endfunction

  function bit in_set(int bank, dram_cmd_t c);
    int rank;
    int ba;
    rank = bank / BANKS_PER_RANK;
    ba   = bank % BANKS_PER_BG;
    if (rank != c.rank) return 0;
    case (c.cmd)
      CMD_PREA, CMD_REFAB, CMD_RFMAB: return 1;
      CMD_PRESB, CMD_REFSB:           return ba == c.ba;
      default:                        return bank == bank_of(c.rank, c.bg, c.ba);
    endcase
  endfunction

  // ===========================================================================
  // Command entry
  // ===========================================================================
  function void command(dram_cmd_t c);
    rank_busy(c);
    case (c.cmd)
      CMD_ACT:                      activate(c);
      CMD_PRE, CMD_PREA, CMD_PRESB: precharge(c);
      CMD_REFAB, CMD_RFMAB:         refresh_all(c);
      CMD_REFSB:                    refresh_same_bank(c);
      CMD_RD, CMD_RDA,
      CMD_WR, CMD_WRA:              column(c);
      default:                      ;
    endcase
  endfunction

  // tRFC1 and tRFM hold off every command to the rank
  function void rank_busy(dram_cmd_t c);
    spacing(c, refab_cmd[c.rank], t_rfc1, "tRFC1");
    spacing(c, rfm_cmd[c.rank], t_rfm, "tRFM");
  endfunction

  // ===========================================================================
  // ACT
  // ===========================================================================
  function void activate(dram_cmd_t c);
    int        bank;
    dram_cmd_t other;

    bank = bank_of(c.rank, c.bg, c.ba);
    if (open[bank]) begin
      log.violation("bank state", cmd_text(c), cmd_text(act_cmd[bank]), $sformatf(
                    "bank still open at row 0x%04h", open_row[bank]));
    end

    spacing_from(c, pre_cmd[bank], pre_nck[bank], t_rp, "tRP");
    spacing(c, act_cmd[bank], t_rc, "tRC");
    spacing(c, refsb_cmd[bank], t_rfcsb, "tRFCsb");
    if (refsb_last[c.rank].valid && refsb_last[c.rank].ba != c.ba) begin
      spacing(c, refsb_last[c.rank], t_rrefd, "tRREFD");
    end

    // Activate spacing
    spacing(c, act_bg[c.rank][c.bg], t_rrd_l, "tRRD_L");
    other = latest_other(act_bg[c.rank], c.bg);
    spacing(c, other, t_rrd_s, "tRRD_S");
    if (faw_window[c.rank].size() == 4) begin
      spacing(c, faw_window[c.rank][0], t_faw, "tFAW");
      void'(faw_window[c.rank].pop_front());
    end
    faw_window[c.rank].push_back(c);

    open[bank]           = 1;
    open_row[bank]       = c.row;
    act_cmd[bank]        = c;
    act_bg[c.rank][c.bg] = c;
  endfunction

  // ===========================================================================
  // PRE, PREA, PREsb
  // ===========================================================================
  function void precharge(dram_cmd_t c);
    int bank;

    if (c.cmd == CMD_PRE) begin
      bank = bank_of(c.rank, c.bg, c.ba);
      if (!open[bank]) begin
        log.violation("bank state", cmd_text(c), cmd_text(pre_cmd[bank]), "bank already closed");
        return;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (in_set(b, c) && open[b]) begin
        close_bank(c, b);
      end
    end
  endfunction

  function void close_bank(dram_cmd_t c, int bank);
    spacing(c, act_cmd[bank], t_ras, "tRAS");
    if (rd_cmd[bank].valid && rd_cmd[bank].nck >= act_cmd[bank].nck) begin
      spacing(c, rd_cmd[bank], t_rtp, "tRTP");
    end
    if (wr_cmd[bank].valid && wr_cmd[bank].nck >= act_cmd[bank].nck) begin
      spacing(c, wr_cmd[bank], t_cwl + BURST_NCK + t_wr, "tWR");
    end
    open[bank]    = 0;
    pre_cmd[bank] = c;
    pre_nck[bank] = c.nck;
  endfunction

  // ===========================================================================
  // REFab, RFMab, REFsb
  // ===========================================================================
  // Report once per command: the first open bank, the latest precharge and the latest REFsb
  function void banks_idle(dram_cmd_t c);
    int open_bank;
    int pre_bank;
    int sb_bank;

    open_bank = -1;
    pre_bank  = -1;
    sb_bank   = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (in_set(b, c)) begin
        if (open[b] && open_bank < 0) open_bank = b;
        if (pre_cmd[b].valid && (pre_bank < 0 || pre_nck[b] > pre_nck[pre_bank])) pre_bank = b;
        if (refsb_cmd[b].valid && (sb_bank < 0 || refsb_cmd[b].nck > refsb_cmd[sb_bank].nck)) begin
          sb_bank = b;
        end
      end
    end

    if (open_bank >= 0) begin
      log.violation("bank state", cmd_text(c), cmd_text(act_cmd[open_bank]), "bank still open");
    end
    if (pre_bank >= 0) begin
      spacing_from(c, pre_cmd[pre_bank], pre_nck[pre_bank], t_rp, "tRP");
    end
    if (sb_bank >= 0) begin
      spacing(c, refsb_cmd[sb_bank], t_rfcsb, "tRFCsb");
    end
  endfunction

  function void refresh_all(dram_cmd_t c);
    banks_idle(c);
    if (c.cmd == CMD_REFAB) refab_cmd[c.rank] = c;
    else rfm_cmd[c.rank] = c;
  endfunction

  function void refresh_same_bank(dram_cmd_t c);
    banks_idle(c);
    if (refsb_last[c.rank].valid && refsb_last[c.rank].ba != c.ba) begin
      spacing(c, refsb_last[c.rank], t_rrefd, "tRREFD");
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (in_set(b, c)) refsb_cmd[b] = c;
    end
    refsb_last[c.rank] = c;
  endfunction

  // ===========================================================================
  // Column commands
  // ===========================================================================
  function bit column_open(dram_cmd_t c, int bank);
    if (!open[bank]) begin
      log.violation("bank state", cmd_text(c), cmd_text(pre_cmd[bank]), "bank closed");
      return 0;
    end
    if (c.col[3:0] != 0) begin
      log.violation("column", cmd_text(c), "none", "column bits [3:0] must be zero for BL16");
    end
    spacing(c, act_cmd[bank], t_rcd, "tRCD");
    return 1;
  endfunction

  function void column(dram_cmd_t c);
    int bank;
    int other_rank;
    bit was_open;

    bank       = bank_of(c.rank, c.bg, c.ba);
    other_rank = 1 - c.rank;
    was_open   = column_open(c, bank);

    if (is_read_cmd(c.cmd)) begin
      spacing(c, rd_bg[c.rank][c.bg], t_ccd_l, "tCCD_L");
      spacing(c, latest_other(rd_bg[c.rank], c.bg), t_ccd_s, "tCCD_S");
      spacing(c, wr_bg[c.rank][c.bg], t_cwl + BURST_NCK + t_wtr_l, "tWTR_L");
      spacing(c, latest_other(wr_bg[c.rank], c.bg), t_cwl + BURST_NCK + t_wtr_s, "tWTR_S");
      spacing(c, latest_any(rd_bg[other_rank]), t_rdrd_dr, "tRDRD_dr");
      spacing(c, latest_any(wr_bg[other_rank]), t_wrrd_dr, "tWRRD_dr");

      dq_burst(c, c.nck + t_cl);

      rd_cmd[bank]        = c;
      rd_bg[c.rank][c.bg] = c;
      if (c.cmd == CMD_RDA && was_open) begin
        auto_precharge(c, bank, c.nck + t_rtp);
      end
    end else begin
      spacing(c, wr_bg[c.rank][c.bg], t_ccd_l_wr, "tCCD_L_WR");
      spacing(c, latest_other(wr_bg[c.rank], c.bg), t_ccd_s, "tCCD_S");
      spacing(c, latest_any(rd_bg[c.rank]), t_rtw, "tRTW");
      spacing(c, latest_any(wr_bg[other_rank]), t_wrwr_dr, "tWRWR_dr");
      spacing(c, latest_any(rd_bg[other_rank]), t_rdwr_dr, "tRDWR_dr");

      dq_burst(c, c.nck + t_cwl);

      wr_cmd[bank]        = c;
      wr_bg[c.rank][c.bg] = c;
      if (c.cmd == CMD_WRA && was_open) begin
        auto_precharge(c, bank, c.nck + t_cwl + BURST_NCK + t_wr);
      end
    end
  endfunction

  // The row closes at max(column rule, ACT + tRAS), and the bank reads as closed at once
  function void auto_precharge(dram_cmd_t c, int bank, longint column_point);
    longint ras_point;
    ras_point     = act_cmd[bank].nck + t_ras;
    open[bank]    = 0;
    pre_cmd[bank] = c;
    pre_nck[bank] = (column_point > ras_point) ? column_point : ras_point;
  endfunction

  // ===========================================================================
  // DQ occupancy
  // ===========================================================================
  function void dq_burst(dram_cmd_t c, longint first);
    dq_burst_t burst;
    longint    gap;
    bit        overlap_seen;
    bit        gap_seen;

    burst.first  = first;
    burst.last   = first + BURST_NCK;
    burst.rank   = c.rank;
    burst.cmd    = c;
    overlap_seen = 0;
    gap_seen     = 0;

    while (bursts.size() > 0 && bursts[0].last < first - DQ_HISTORY_NCK) begin
      void'(bursts.pop_front());
    end

    foreach (bursts[i]) begin
      if (burst.first < bursts[i].last && bursts[i].first < burst.last) begin
        if (!overlap_seen) begin
          log.violation("DQ overlap", cmd_text(c), cmd_text(bursts[i].cmd), $sformatf(
                        "data at nCK %0d..%0d meets %0d..%0d",
                        burst.first,
                        burst.last - 1,
                        bursts[i].first,
                        bursts[i].last - 1
                        ));
        end
        overlap_seen = 1;
      end else if (bursts[i].rank != burst.rank) begin
        gap = (burst.first >= bursts[i].last) ? burst.first - bursts[i].last
                                             : bursts[i].first - burst.last;
        if (gap < t_rtrs && !gap_seen) begin
          log.violation("tRTRS", cmd_text(c), cmd_text(bursts[i].cmd), $sformatf(
                        "rank switch gap on DQ %0d < %0d nCK", gap, t_rtrs));
          gap_seen = 1;
        end
      end
    end

    // Keep the queue ordered by start time
    begin
      int at;
      at = bursts.size();
      while (at > 0 && bursts[at-1].first > burst.first) at--;
      bursts.insert(at, burst);
    end
  endfunction

endclass
