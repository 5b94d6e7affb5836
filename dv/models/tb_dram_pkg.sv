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
  localparam int ABO_WINDOW = 63;  // controller cycles, 180 ns
  localparam int ALERT_DETECT = 3;  // fall of ALERT_n to the controller's episode start
  localparam int REFAB_EXEMPT = 1;  // REFab in progress, tRFC1 end to the first RFMab
  localparam int FORCED_EXEMPT = 2;  // forced unit, tRFC and tRP end to the first RFMab
  localparam int RFM_EXEMPT = 1;  // RFMab in progress, tRFM end to the first RFMab
  localparam int CA_HISTORY_NCK = 16;
  localparam int DQ_HISTORY_NCK = 128;
  localparam int PRINT_LIMIT = 1000;

  localparam int DEFAULT_ALERT_TH = 64;
  localparam int DEFAULT_RFM_NEED = 1;
  localparam int DEFAULT_TRFM_NS = 350;
  localparam int DEFAULT_PHY_RDLAT = 2;
  localparam int DEFAULT_ROWS = 65536;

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
