// =============================================================================
// tb_dram_pkg.sv : DDR5 subchannel model types and checker classes
// =============================================================================

package tb_dram_pkg;

  import hz_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int BURST_NCK = 8;
  localparam int TCK_PS = 357;
  localparam int ABO_WINDOW = 63;  // tABO_ACT, controller cycles, 180 ns
  localparam int ALERT_DETECT = 3;  // fall of ALERT_n to the controller's episode start
  localparam int ALERT_FIXED = 6;  // detection, last command and one arbitration loss
  localparam int ALERT_STOP_AB = 2;  // least stop term, all-bank
  localparam int ALERT_STOP_SB = 4;  // least stop term, same-bank
  localparam int ALERT_STEP = 4;  // least drain and tRP terms
  localparam int ALERT_JOB_GAP = 8;  // least tRFC1, tRFCsb and tRFM for the bound
  localparam int REFAB_EXEMPT = 1;  // REFab in progress, tRFC1 end to the first RFMab
  localparam int FORCED_EXEMPT = 2;  // REFsb or forced unit, tRFC and tRP end to the first RFMab
  localparam int RFM_EXEMPT = 1;  // RFMab in progress, tRFM end to the first RFMab
  localparam int CA_HISTORY_NCK = 16;
  localparam int DQ_HISTORY_NCK = 128;
  localparam int PRINT_LIMIT = 1000;

  localparam int DEFAULT_ALERT_TH = 64;
  localparam int DEFAULT_RFM_NEED = 1;
  localparam int DEFAULT_TRFM_NS = 350;
  localparam int DEFAULT_PHY_RDLAT = 2;
  localparam int DEFAULT_ROWS = 65536;
  localparam int DEFAULT_STOP_BOUND = 34;

  typedef logic [BLOCK_ADDR_W-1:0] block_t;
  typedef logic [AXI_DATA_W-1:0] burst_data_t;
  typedef logic [AXI_STRB_W-1:0] burst_mask_t;

  // ===========================================================================
  // Decoded command
  // ===========================================================================
  typedef struct {
    bit     valid;
    longint cycle;
    int     slot;
    int     phase;
    longint nck;
    cmd_e   cmd;
    int     rank;
    int     bg;
    int     ba;
    int     row;
    int     col;
    bit     trace_valid;
    int     domain;
  } dram_cmd_t;

  // One burst on DQ, nCK [first, last)
  typedef struct {
    longint    first;
    longint    last;
    int        rank;
    dram_cmd_t cmd;
  } dq_burst_t;

  // CA bus nCK owned by a command
  typedef struct {
    longint    nck;
    dram_cmd_t cmd;
  } ca_slot_t;

  // PHY transfer expected in a given cycle
  typedef struct {
    longint    due;
    block_t    block;
    dram_cmd_t cmd;
  } phy_xfer_t;

  typedef struct {
    longint      due;
    burst_data_t data;
  } phy_return_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic bit is_known_cmd(cmd_e kind);
    return (kind >= CMD_ACT) && (kind <= CMD_WRA);
  endfunction

  function automatic bit is_two_cycle(cmd_e kind);
    return (kind == CMD_ACT) || is_col_cmd(kind);
  endfunction

  function automatic bit is_queue_cmd(cmd_e kind);
    return (kind == CMD_ACT) || (kind == CMD_PRE) || is_col_cmd(kind);
  endfunction

  function automatic int bank_of(int rank, int bg, int ba);
    return rank * BANKS_PER_RANK + bg * BANKS_PER_BG + ba;
  endfunction

  function automatic string cmd_name(cmd_e kind);
    case (kind)
      CMD_ACT:   return "ACT";
      CMD_PRE:   return "PRE";
      CMD_PREA:  return "PREA";
      CMD_PRESB: return "PREsb";
      CMD_REFAB: return "REFab";
      CMD_REFSB: return "REFsb";
      CMD_RFMAB: return "RFMab";
      CMD_RD:    return "RD";
      CMD_RDA:   return "RDA";
      CMD_WR:    return "WR";
      CMD_WRA:   return "WRA";
      default:   return $sformatf("CMD_%0h", 4'(kind));
    endcase
  endfunction

  function automatic string cmd_text(dram_cmd_t c);
    string where;
    if (!c.valid) return "none";
    where = $sformatf("cycle %0d ph%0d", c.cycle, c.phase);
    case (c.cmd)
      CMD_ACT: begin
        return $sformatf("ACT r%0d bg%0d ba%0d row 0x%04h (%s)", c.rank, c.bg, c.ba, c.row, where);
      end
      CMD_PRE: begin
        return $sformatf("PRE r%0d bg%0d ba%0d (%s)", c.rank, c.bg, c.ba, where);
      end
      CMD_PREA, CMD_REFAB, CMD_RFMAB: begin
        return $sformatf("%s r%0d (%s)", cmd_name(c.cmd), c.rank, where);
      end
      CMD_PRESB, CMD_REFSB: begin
        return $sformatf("%s r%0d ba%0d (%s)", cmd_name(c.cmd), c.rank, c.ba, where);
      end
      default: begin
        return $sformatf("%s r%0d bg%0d ba%0d col 0x%03h (%s)", cmd_name(c.cmd), c.rank, c.bg, c.ba,
                         c.col, where);
      end
    endcase
  endfunction

  // Block address {row, rank, bank, column burst index, bank group}, AXI bits [33:6]
  function automatic block_t block_of(int rank, int bg, int ba, int row, int col);
    block_t block;
    block = {ROW_W'(row), RANK_W'(rank), BA_W'(ba), COL_BURST_W'(col >> 4), BG_W'(bg)};
    return block;
  endfunction

  // Unwritten memory: word k is {block address, 0x5A00_0000 | k}
  function automatic burst_data_t init_pattern(block_t block);
    burst_data_t data;
    for (int k = 0; k < AXI_DATA_W / 64; k++) begin
      data[64*k+:64] = {32'(block), 32'h5A00_0000 | 32'(k)};
    end
    return data;
  endfunction

  function automatic int ns_to_nck(int ns);
    return (ns * 1000 + TCK_PS / 2) / TCK_PS;
  endfunction

  function automatic int nck_cycles(int nck);
    return (nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  endfunction

  // ===========================================================================
  // ALERT-to-RFM bound (Refresh, RFM and ALERT Back-Off, section 3.2)
  // ===========================================================================
  function automatic int alert_step(int nck);
    return (nck_cycles(nck) < ALERT_STEP) ? ALERT_STEP : nck_cycles(nck);
  endfunction

  function automatic int alert_precharge(timing_cfg_t t);
    return alert_step(int'(t.t_rp));
  endfunction

  // Fall of ALERT_n to the first RFMab of a rank, 6 + S + D + R
  function automatic int alert_total(timing_cfg_t t, int stop_bound, bit same_bank);
    int least;
    least = same_bank ? ALERT_STOP_SB : ALERT_STOP_AB;
    return ALERT_FIXED + ((stop_bound < least) ? least : stop_bound) +
        alert_step(int'(t.t_cwl) + 8 + int'(t.t_wr)) + alert_precharge(t);
  endfunction

  function automatic bit alert_bound_holds(timing_cfg_t t);
    int job_least;
    job_least = nck_cycles(int'(t.t_rfc1));
    if (nck_cycles(int'(t.t_rfcsb)) < job_least) job_least = nck_cycles(int'(t.t_rfcsb));
    if (nck_cycles(int'(t.t_rfm)) < job_least) job_least = nck_cycles(int'(t.t_rfm));
    return job_least >= ALERT_JOB_GAP && nck_cycles(int'(t.t_rfm)) >= alert_precharge(t) + 2;
  endfunction

  // First RFMab on the subchannel. A rank with no refresh in progress and no
  // forced unit meets the first rule or its own tRFM rule (free_limit). Every
  // rank counts when none is free, and only the rank bounds apply when every
  // rank is inside tRFM at the episode start.
  function automatic longint alert_subchannel_limit(
      longint first, longint free_limit[NUM_RANKS], bit in_refresh[NUM_RANKS],
      bit in_rfm[NUM_RANKS], output bit checked);
    longint limit;
    bit     any_free;
    bit     all_rfm;
    checked  = 1'b0;
    any_free = 1'b0;
    all_rfm  = 1'b1;
    limit    = first;
    for (int r = 0; r < NUM_RANKS; r++) begin
      any_free |= !in_refresh[r];
      all_rfm &= in_rfm[r];
    end
    if (all_rfm) return first;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (any_free && in_refresh[r]) continue;
      if (!checked || free_limit[r] < limit) limit = free_limit[r];
      checked = 1'b1;
    end
    return (limit < first) ? first : limit;
  endfunction

  // ===========================================================================
  // Classes
  // ===========================================================================
  `include "tb_dram_log.sv"
  `include "tb_ca_check.sv"
  `include "tb_timing_check.sv"
  `include "tb_prac_model.sv"
  `include "tb_refresh_check.sv"
  `include "tb_phy_model.sv"
  `include "tb_dram_core.sv"

endpackage
