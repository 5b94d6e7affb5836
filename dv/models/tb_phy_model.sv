// =============================================================================
// tb_phy_model.sv : DFI data path and sparse burst storage
// =============================================================================

class tb_phy_model;

  tb_dram_log  log;

  int          t_wrdata;
  int          t_rddata_en;
  int          rdlat;

  // ===========================================================================
  // Storage, one entry per written 64-byte block
  // ===========================================================================
  burst_data_t mem            [block_t];
  burst_data_t older          [block_t];
  longint      written_by     [block_t];

  // ===========================================================================
  // Transfers in flight
  // ===========================================================================
  phy_xfer_t   wr_expect      [      $];
  phy_xfer_t   rd_expect      [      $];
  phy_return_t returns        [      $];

  bit          out_valid;
  burst_data_t out_data;

  int unsigned bursts_written;
  int unsigned bursts_read;

  function new(tb_dram_log log);
    this.log       = log;
    t_wrdata       = int'(TIMING_RESET.t_wrdata);
    t_rddata_en    = int'(TIMING_RESET.t_rddata_en);
    rdlat          = DEFAULT_PHY_RDLAT;
    out_valid      = 0;
    out_data       = '0;
    bursts_written = 0;
    bursts_read    = 0;
  endfunction

  function void set_rdlat(int cycles);
    rdlat = (cycles < 1) ? 1 : cycles;
  endfunction

  function void reset();
    wr_expect.delete();
    rd_expect.delete();
    returns.delete();
    out_valid = 0;
  endfunction

  function void column(dram_cmd_t c);
    phy_xfer_t xfer;
    xfer.block = block_of(c.rank, c.bg, c.ba, c.row, c.col);
    xfer.cmd   = c;
    if (is_write_cmd(c.cmd)) begin
      xfer.due = c.cycle + t_wrdata;
      wr_expect.push_back(xfer);
    end else begin
      xfer.due = c.cycle + t_rddata_en;
      rd_expect.push_back(xfer);
    end
  endfunction

  // ===========================================================================
  // Storage access
  // ===========================================================================
  function burst_data_t peek(block_t block);
    return mem.exists(block) ? mem[block] : init_pattern(block);
  endfunction

  // A WR issued after the RD but landing first must not be seen by that RD
  function burst_data_t read_for(block_t block, longint rd_cycle);
    if (mem.exists(block) && written_by[block] > rd_cycle) return older[block];
    return peek(block);
  endfunction

  function void store(phy_xfer_t xfer, burst_data_t data, burst_mask_t mask);
    burst_data_t merged;
    merged = peek(xfer.block);
    older[xfer.block] = merged;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (!mask[i]) merged[8*i+:8] = data[8*i+:8];
    end
    mem[xfer.block]        = merged;
    written_by[xfer.block] = xfer.cmd.cycle;
    bursts_written++;
  endfunction

  // ===========================================================================
  // One controller cycle of DFI
  // ===========================================================================
  // Transfers due before this cycle, or in it with the enable low, are reported and dropped
  function void drop_missed(ref phy_xfer_t expect_q[$], input string rule, input string signal,
                            input longint cycle, input bit enable);
    while (expect_q.size() > 0 && expect_q[0].due < cycle) begin
      log.violation(rule, {"no ", signal}, cmd_text(expect_q[0].cmd), $sformatf(
                    "expected in cycle %0d", expect_q[0].due));
      void'(expect_q.pop_front());
    end
    if (!enable && expect_q.size() > 0 && expect_q[0].due == cycle) begin
      log.violation(rule, {"no ", signal}, cmd_text(expect_q[0].cmd), $sformatf(
                    "expected in cycle %0d", cycle));
      void'(expect_q.pop_front());
    end
  endfunction

  function void step(longint cycle, bit wr_en, burst_data_t wr_data, burst_mask_t wr_mask,
                     bit rd_en);
    // Write data
    drop_missed(wr_expect, "wrdata", "wrdata_en", cycle, wr_en);
    if (wr_en) begin
      if (wr_expect.size() > 0 && wr_expect[0].due == cycle) begin
        store(wr_expect[0], wr_data, wr_mask);
        void'(wr_expect.pop_front());
      end else begin
        log.violation("wrdata", "wrdata_en", "none", $sformatf("no WR %0d cycles earlier", t_wrdata
                      ));
      end
    end

    // Read enable
    drop_missed(rd_expect, "rddata_en", "rddata_en", cycle, rd_en);
    if (rd_en) begin
      if (rd_expect.size() > 0 && rd_expect[0].due == cycle) begin
        returns.push_back('{due: cycle + rdlat,
                          data: read_for(rd_expect[0].block, rd_expect[0].cmd.cycle)});
        bursts_read++;
        void'(rd_expect.pop_front());
      end else begin
        log.violation("rddata_en", "rddata_en", "none", $sformatf(
                      "no RD %0d cycles earlier", t_rddata_en));
        returns.push_back('{due: cycle + rdlat, data: '0});
      end
    end

    // Read data for the next cycle
    out_valid = 0;
    if (returns.size() > 0 && returns[0].due <= cycle + 1) begin
      out_valid = 1;
      out_data  = returns[0].data;
      void'(returns.pop_front());
    end
  endfunction

endclass
