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
  // Register fields of build-dependent live width
  // ===========================================================================
  // Queue caps, watermarks and the write margin are stored at the width of
  // the register map. The live value saturates at the largest value that the
  // build's field holds.
  localparam int RD_CAP_FIELD_W = 7;
  localparam int WQ_FIELD_W = 6;

  typedef logic [RD_CAP_FIELD_W-1:0] rd_cap_field_t;
  typedef logic [WQ_FIELD_W-1:0] wq_field_t;

  // Domain shadow registers at register map widths
  typedef struct packed {
    logic                   enable;
    logic [WEIGHT_W-1:0]    weight;
    rd_cap_field_t          rd_cap;
    wq_field_t              wr_cap;
    logic [BUDGET_W-1:0]    budget;
    logic [CYC_W-1:0]       starve;
    logic [QUOTA_W-1:0]     prd_quota;
    logic [PRD_PHASE_W-1:0] prd_phase;
  } dom_shadow_t;

  localparam logic [RD_CAP_FIELD_W:0] RD_CAP_LIVE_MAX = (RD_CAP_FIELD_W + 1)'((1 << RQ_CNT_W) - 1);
  localparam logic [WQ_FIELD_W:0] WQ_LIVE_MAX = (WQ_FIELD_W + 1)'((1 << WQ_CNT_W) - 1);

  function automatic logic [RQ_CNT_W-1:0] rq_limit(rd_cap_field_t value);
    return ({1'b0, value} > RD_CAP_LIVE_MAX) ? '1 : RQ_CNT_W'(value);
  endfunction

  function automatic logic [WQ_CNT_W-1:0] wq_limit(wq_field_t value);
    return ({1'b0, value} > WQ_LIVE_MAX) ? '1 : WQ_CNT_W'(value);
  endfunction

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
