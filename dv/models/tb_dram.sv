// =============================================================================
// tb_dram.sv : DDR5 subchannel and DFI PHY model
// =============================================================================

module tb_dram
  import hz_pkg::*;
  import tb_dram_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command slot 0
    input logic                i_cmd0_valid,
    input logic [         3:0] i_cmd0_type,
    input logic [  RANK_W-1:0] i_cmd0_rank,
    input logic [    BG_W-1:0] i_cmd0_bg,
    input logic [    BA_W-1:0] i_cmd0_ba,
    input logic [   ROW_W-1:0] i_cmd0_row,
    input logic [   COL_W-1:0] i_cmd0_col,
    input logic [ PHASE_W-1:0] i_cmd0_phase,
    input logic                i_cmd0_trace_valid,
    input logic [DOMAIN_W-1:0] i_cmd0_trace_domain,

    // Command slot 1
    input logic                i_cmd1_valid,
    input logic [         3:0] i_cmd1_type,
    input logic [  RANK_W-1:0] i_cmd1_rank,
    input logic [    BG_W-1:0] i_cmd1_bg,
    input logic [    BA_W-1:0] i_cmd1_ba,
    input logic [   ROW_W-1:0] i_cmd1_row,
    input logic [   COL_W-1:0] i_cmd1_col,
    input logic [ PHASE_W-1:0] i_cmd1_phase,
    input logic                i_cmd1_trace_valid,
    input logic [DOMAIN_W-1:0] i_cmd1_trace_domain,

    // DFI-style data
    input  logic                  i_dfi_wrdata_en,
    input  logic [AXI_DATA_W-1:0] i_dfi_wrdata,
    input  logic [AXI_STRB_W-1:0] i_dfi_wrdata_mask,
    input  logic                  i_dfi_rddata_en,
    output logic                  o_dfi_rddata_valid,
    output logic [AXI_DATA_W-1:0] o_dfi_rddata,

    // ALERT_n, shared by both ranks
    output logic o_alert_n
);

  tb_dram_core core;

  // ===========================================================================
  // Model access
  // ===========================================================================
  // Objects are built on first use because other initial blocks may call in at time 0
  function automatic tb_dram_core model();
    if (core == null) core = new();
    return core;
  endfunction

  function automatic dram_cmd_t slot_cmd(
      int slot, logic valid, logic [3:0] kind, logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
      logic [BA_W-1:0] ba, logic [ROW_W-1:0] row, logic [COL_W-1:0] col, logic [PHASE_W-1:0] phase,
      logic trace_valid, logic [DOMAIN_W-1:0] domain, longint cycle);
    dram_cmd_t c;
    c.valid       = (valid === 1'b1);
    c.cycle       = cycle;
    c.slot        = slot;
    c.phase       = int'(phase);
    c.nck         = cycle * NCK_PER_CYCLE + int'(phase);
    c.cmd         = cmd_e'(kind);
    c.rank        = int'(rank);
    c.bg          = int'(bg);
    c.ba          = int'(ba);
    c.row         = int'(row);
    c.col         = int'(col);
    c.trace_valid = trace_valid;
    c.domain      = int'(domain);
    return c;
  endfunction

  // ===========================================================================
  // Sampling and outputs
  // ===========================================================================
  always @(posedge i_clk) begin
    tb_dram_core m;
    dram_cmd_t   slot0;
    dram_cmd_t   slot1;

    m = model();
    slot0 = slot_cmd(
      0,
      i_cmd0_valid,
      i_cmd0_type,
      i_cmd0_rank,
      i_cmd0_bg,
      i_cmd0_ba,
      i_cmd0_row,
      i_cmd0_col,
      i_cmd0_phase,
      i_cmd0_trace_valid,
      i_cmd0_trace_domain,
      m.log.cycle
    );
    slot1 = slot_cmd(
      1,
      i_cmd1_valid,
      i_cmd1_type,
      i_cmd1_rank,
      i_cmd1_bg,
      i_cmd1_ba,
      i_cmd1_row,
      i_cmd1_col,
      i_cmd1_phase,
      i_cmd1_trace_valid,
      i_cmd1_trace_domain,
      m.log.cycle
    );
    m.clock(i_rst_n, slot0, slot1, i_dfi_wrdata_en === 1'b1, i_dfi_wrdata, i_dfi_wrdata_mask,
            i_dfi_rddata_en === 1'b1);

    o_dfi_rddata_valid <= m.phy.out_valid;
    o_dfi_rddata       <= m.phy.out_data;
    o_alert_n          <= !m.prac.wire_low;
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================
  function automatic void set_timing(timing_cfg_t t);
    tb_dram_core m;
    m = model();
    m.set_timing(t);
  endfunction

  function automatic void set_refresh_check(bit on, int postpone_limit, int pullin_limit,
                                            bit same_bank);
    tb_dram_core m;
    m = model();
    m.refresh.start(on, postpone_limit, pullin_limit, same_bank, int'(m.tim.t_refi), m.log.cycle);
  endfunction

  function automatic void set_prac(int threshold, int rfm_needed, int abo_delay, int trfm_ns,
                                   bit release_at_end);
    tb_dram_core m;
    m = model();
    m.prac.configure(threshold, rfm_needed, abo_delay, trfm_ns, release_at_end);
  endfunction

  function automatic void set_alert_bound(int stop_bound, bit same_bank);
    tb_dram_core m;
    m = model();
    m.prac.set_alert_bound(stop_bound, same_bank);
  endfunction

  function automatic void set_phy_rdlat(int cycles);
    tb_dram_core m;
    m = model();
    m.phy.set_rdlat(cycles);
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================
  function automatic int unsigned error_count();
    tb_dram_core m;
    m = model();
    return m.log.total;
  endfunction

  function automatic int unsigned rule_error_count(string rule);
    tb_dram_core m;
    m = model();
    return m.log.count(rule);
  endfunction

  function automatic void report();
    tb_dram_core m;
    m = model();
    m.report();
  endfunction

  function automatic longint cycle_now();
    tb_dram_core m;
    m = model();
    return m.log.cycle;
  endfunction

  function automatic int unsigned alert_count();
    tb_dram_core m;
    m = model();
    return m.prac.falls;
  endfunction

  function automatic int unsigned rfm_count();
    tb_dram_core m;
    m = model();
    return m.prac.rfm_cycles.size();
  endfunction

  function automatic void get_rfm_cycles(output longint q[$]);
    tb_dram_core m;
    m = model();
    q = m.prac.rfm_cycles;
  endfunction

  function automatic void get_rfm_ranks(output int q[$]);
    tb_dram_core m;
    m = model();
    q = m.prac.rfm_ranks;
  endfunction

  function automatic int unsigned max_row_count();
    tb_dram_core m;
    m = model();
    return m.prac.peak;
  endfunction

  function automatic int unsigned row_count(int rank, int bg, int ba, int row);
    tb_dram_core m;
    m = model();
    return m.prac.row_count(bank_of(rank, bg, ba), row);
  endfunction

  function automatic int unsigned act_count(int domain);
    tb_dram_core m;
    m = model();
    return m.prac.act_by_domain[domain];
  endfunction

  function automatic int unsigned act_total();
    tb_dram_core m;
    m = model();
    return m.prac.act_total;
  endfunction

  function automatic burst_data_t peek(block_t block);
    tb_dram_core m;
    m = model();
    return m.phy.peek(block);
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cmd0_valid, i_cmd1_valid, i_dfi_wrdata_en, i_dfi_rddata_en}
  ));

  a_rddata_no_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_dfi_rddata_valid);

endmodule
