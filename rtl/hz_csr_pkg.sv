// =============================================================================
// hz_csr_pkg.sv : register file types, counter numbering and byte lanes
// =============================================================================

package hz_csr_pkg;

  import hz_pkg::*;

  // ===========================================================================
  // Counter widths
  // ===========================================================================
  localparam int CNT_W = 64;
  localparam int CNT_HALF_W = 32;
  localparam int CNT_KIND_W = 3;
  localparam int BURST_BYTES = 64;

  // ===========================================================================
  // Counter kinds, in register order
  // ===========================================================================
  localparam int NUM_DOM_CNT = 5;
  localparam int NUM_GLOBAL_CNT = 3;

  localparam int CNT_ACT = 0;
  localparam int CNT_ALERT = 1;
  localparam int CNT_STALL = 2;
  localparam int CNT_RFM = 3;
  localparam int CNT_BYTES = 4;

  localparam int GCNT_PRD_RFM = 0;
  localparam int GCNT_REF = 1;
  localparam int GCNT_EPISODE = 2;

  // One counter of the map: a per-domain counter, or a global one with domain 0
  typedef struct packed {
    logic                  is_global;
    domain_t               domain;
    logic [CNT_KIND_W-1:0] kind;
  } cnt_id_t;

  // ===========================================================================
  // Global register hits
  // ===========================================================================
  typedef struct packed {
    logic ctrl;
    logic apply;
    logic mode;
    logic status;
    logic sched;
    logic rdidle;
    logic abo;
    logic refresh;
    logic prd_period;
    logic prd_cfg;
    logic prd_rot;
  } global_hit_t;

  // ===========================================================================
  // Byte lane merge
  // ===========================================================================
  function automatic logic [APB_DATA_W-1:0] merge_lanes(
      logic [APB_DATA_W-1:0] old_word, logic [APB_DATA_W-1:0] new_word, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

endpackage
