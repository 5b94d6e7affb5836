// =============================================================================
// tb_dram_core.sv : DDR5 subchannel model behind tb_dram
// =============================================================================

class tb_dram_core;

  tb_dram_log      log;
  tb_ca_check      ca;
  tb_timing_check  timing;
  tb_prac_model    prac;
  tb_refresh_check refresh;
  tb_phy_model     phy;

  timing_cfg_t     tim;
  int unsigned     cmd_total[cmd_e];
  bit              in_reset;

  function new();
    int    value;
    string text;

    log     = new();
    ca      = new(log);
    timing  = new(log);
    prac    = new(log);
    refresh = new(log);
    phy     = new(log);
    set_timing(TIMING_RESET);
    in_reset = 0;

    // Plusargs
    if ($value$plusargs("DRAM_ALERT_TH=%d", value)) prac.threshold = value;
    if ($value$plusargs("DRAM_RFM_NEEDED=%d", value)) begin
      prac.rfm_needed = value;
      prac.abo_delay  = value;
    end
    if ($value$plusargs("DRAM_ABO_DELAY=%d", value)) prac.abo_delay = value;
    if ($value$plusargs("DRAM_TRFM_NS=%d", value)) prac.trfm_nck = ns_to_nck(value);
    if ($value$plusargs("DRAM_RELEASE=%s", text)) prac.release_at_end = (text == "END");
    if ($value$plusargs("PHY_RDLAT=%d", value)) phy.set_rdlat(value);
    if ($value$plusargs("DRAM_ROWS_PER_BANK=%d", value)) prac.rows_per_bank = value;
    for (int r = 0; r < NUM_RANKS; r++) prac.acts_since[r] = prac.abo_delay;
  endfunction

  function void set_timing(timing_cfg_t t);
    tim = t;
    timing.set_timing(t);
    prac.tim        = t;
    phy.t_wrdata    = int'(t.t_wrdata);
    phy.t_rddata_en = int'(t.t_rddata_en);
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================
  function void command(dram_cmd_t c);
    if (!is_known_cmd(c.cmd)) begin
      log.violation("slot", cmd_text(c), "none", "unknown command type");
      return;
    end
    if (cmd_total.exists(c.cmd)) cmd_total[c.cmd]++;
    else cmd_total[c.cmd] = 1;

    // The row of a column command is the bank's open row, not the slot's row field
    if (is_col_cmd(c.cmd) && timing.open[bank_of(c.rank, c.bg, c.ba)]) begin
      c.row = timing.open_row[bank_of(c.rank, c.bg, c.ba)];
    end
    ca.command(c);
    timing.command(c);
    refresh.command(c);
    if (c.cmd == CMD_ACT) prac.activate(c);
    if (c.cmd == CMD_RFMAB) prac.refresh_management(c, timing.t_rfm);
    if (c.cmd == CMD_REFAB) prac.refresh(c, timing.t_rfc1, timing.t_rp);
    if (c.cmd == CMD_REFSB) prac.refresh(c, timing.t_rfcsb, timing.t_rp);
    if (is_col_cmd(c.cmd)) phy.column(c);
  endfunction

  // Bank state, counters and ALERT belong to the DRAM and survive a controller reset
  function void clock(bit rst_n, dram_cmd_t slot0, dram_cmd_t slot1, bit wr_en,
                      burst_data_t wr_data, burst_mask_t wr_mask, bit rd_en);
    in_reset = !rst_n;
    if (in_reset) begin
      phy.reset();
      refresh.stop();
    end else begin
      if (slot0.valid && slot1.valid && slot1.nck < slot0.nck) begin
        command(slot1);
        command(slot0);
      end else begin
        if (slot0.valid) command(slot0);
        if (slot1.valid) command(slot1);
      end
      phy.step(log.cycle, wr_en, wr_data, wr_mask, rd_en);
      refresh.step(log.cycle);
    end
    prac.step(log.cycle, in_reset);
    log.cycle++;
  endfunction

  // ===========================================================================
  // Summary
  // ===========================================================================
  function void report();
    string line;

    line = "tb_dram: commands";
    foreach (cmd_total[kind]) line = {line, $sformatf(" %s %0d", cmd_name(kind), cmd_total[kind])};
    $display("%s", line);
    $display("tb_dram: bursts written %0d, read %0d", phy.bursts_written, phy.bursts_read);
    $display("tb_dram: ALERT_n fell %0d times (%0d across a reset), %0d RFMab, peak row count %0d",
             prac.falls, prac.waived_falls, prac.rfm_cycles.size(), prac.peak);
    if (prac.unbounded_falls != 0) begin
      $display("tb_dram: %0d falls unchecked, timing outside the range of the ALERT-to-RFM bound",
               prac.unbounded_falls);
    end
    line = "tb_dram: ACT per domain";
    foreach (prac.act_by_domain[d]) begin
      if (prac.act_by_domain[d] != 0)
        line = {line, $sformatf(" d%0d %0d", d, prac.act_by_domain[d])};
    end
    $display("%s", line);
    log.report();
  endfunction

endclass
