// =============================================================================
// hz_pkg.sv : shared types, widths and encodings
// =============================================================================

package hz_pkg;

  // ===========================================================================
  // AXI4 and APB4
  // ===========================================================================
  localparam int AXI_DATA_W   = 512;
  localparam int AXI_STRB_W   = AXI_DATA_W / 8;
  localparam int AXI_ID_W     = 8;
  localparam int AXI_ADDR_W   = 40;
  localparam int AXI_USER_W   = 4;
  localparam int AXI_LEN_W    = 8;
  localparam int MEM_ADDR_W   = 34;
  localparam int BLOCK_ADDR_W = MEM_ADDR_W - 6;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR  = 2'b01;
  localparam logic [1:0] BURST_WRAP  = 2'b10;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // ===========================================================================
  // Domains, DRAM geometry and queues
  // ===========================================================================
  // HZ_REDUCED selects the small build of the layout flow and the proofs
`ifdef HZ_REDUCED
  localparam int NUM_DOMAINS  = 8;
  localparam int NUM_BG       = 2;
  localparam int BANKS_PER_BG = 2;
  localparam int RQ_DEPTH     = 16;
  localparam int WQ_DEPTH     = 8;
`else
  localparam int NUM_DOMAINS  = 16;
  localparam int NUM_BG       = 8;
  localparam int BANKS_PER_BG = 4;
  localparam int RQ_DEPTH     = 64;
  localparam int WQ_DEPTH     = 32;
`endif

  localparam int DOMAIN_W    = $clog2(NUM_DOMAINS);

  localparam int NUM_RANKS     = 2;
  localparam int BANKS_PER_RANK = NUM_BG * BANKS_PER_BG;
  localparam int NUM_BANKS     = NUM_RANKS * BANKS_PER_RANK;
  localparam int RANK_W        = 1;
  localparam int BG_W          = $clog2(NUM_BG);
  localparam int BA_W          = $clog2(BANKS_PER_BG);
  localparam int BANK_W        = RANK_W + BG_W + BA_W;
  localparam int ROW_W         = 16;
  localparam int COL_W         = 10;
  localparam int COL_BURST_W   = 6;

  localparam int RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam int WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int ENTRY_IDX_W = RQ_IDX_W;
  localparam int RQ_CNT_W = RQ_IDX_W + 1;
  localparam int WQ_CNT_W = WQ_IDX_W + 1;
  localparam int GEN_W    = 2;

  localparam int AR_SLOTS_PER_DOMAIN = 4;

  // Flat bank index {rank, bank group, bank}
  typedef logic [BANK_W-1:0] bank_idx_t;
  typedef logic [DOMAIN_W-1:0] domain_t;

  // ===========================================================================
  // DDR5 commands
  // ===========================================================================
  typedef enum logic [3:0] {
    CMD_NOP   = 4'h0,
    CMD_ACT   = 4'h1,
    CMD_PRE   = 4'h2,
    CMD_PREA  = 4'h3,
    CMD_PRESB = 4'h4,
    CMD_REFAB = 4'h5,
    CMD_REFSB = 4'h6,
    CMD_RFMAB = 4'h7,
    CMD_RD    = 4'h8,
    CMD_RDA   = 4'h9,
    CMD_WR    = 4'hA,
    CMD_WRA   = 4'hB
  } cmd_e;

  localparam int PHASE_W   = 3;
  localparam int NCK_PER_CYCLE = 8;
  localparam logic [PHASE_W-1:0] COL_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] ROW_PHASE = 3'd4;

  // Stage 1 evaluates readiness for the cycle in which its pick is on the issued bus
  localparam int SCHED_LOOKAHEAD = 3;

  // A block seen by stage 1 in cycle b covers the issued bus from cycle b + BLOCK_COVER on
  localparam int BLOCK_COVER = 3;

  // Trace field: valid clear means maintenance, charged to no domain
  typedef struct packed {
    logic    valid;
    domain_t domain;
  } trace_t;

  // One command slot as seen at the top-level ports
  typedef struct packed {
    logic                  valid;
    cmd_e                  cmd;
    logic [RANK_W-1:0]     rank;
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       ba;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic [PHASE_W-1:0]    phase;
    trace_t                trace;
  } slot_t;

  // Issued command bus: a slot plus the queue entry it came from
  typedef struct packed {
    slot_t                 slot;
    logic                  from_queue;
    logic                  is_write;
    logic [ENTRY_IDX_W-1:0] entry;
  } issued_t;

  function automatic bank_idx_t slot_bank(slot_t s);
    return {s.rank, s.bg, s.ba};
  endfunction

  function automatic logic is_col_cmd(cmd_e c);
    return (c == CMD_RD) || (c == CMD_RDA) || (c == CMD_WR) || (c == CMD_WRA);
  endfunction

  function automatic logic is_read_cmd(cmd_e c);
    return (c == CMD_RD) || (c == CMD_RDA);
  endfunction

  function automatic logic is_write_cmd(cmd_e c);
    return (c == CMD_WR) || (c == CMD_WRA);
  endfunction

  // Every (domain, bank) pair of the given ranks, pair index {domain, bank}
  function automatic logic [NUM_DOMAINS*NUM_BANKS-1:0] rank_pairs(logic [NUM_RANKS-1:0] ranks);
    logic [NUM_DOMAINS*NUM_BANKS-1:0] pairs;
    pairs = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        pairs[d*NUM_BANKS+r*BANKS_PER_RANK+:BANKS_PER_RANK] = {BANKS_PER_RANK{ranks[r]}};
      end
    end
    return pairs;
  endfunction

  // ===========================================================================
  // Timing registers (nCK unless noted)
  // ===========================================================================
  localparam int TIM_W   = 11;
  localparam int CYC_W   = 16;

  typedef struct packed {
    logic [TIM_W-1:0] t_rcd;
    logic [TIM_W-1:0] t_rp;
    logic [TIM_W-1:0] t_ras;
    logic [TIM_W-1:0] t_rc;
    logic [TIM_W-1:0] t_cl;
    logic [TIM_W-1:0] t_cwl;
    logic [TIM_W-1:0] t_rrd_s;
    logic [TIM_W-1:0] t_rrd_l;
    logic [TIM_W-1:0] t_faw;
    logic [TIM_W-1:0] t_ccd_s;
    logic [TIM_W-1:0] t_ccd_l;
    logic [TIM_W-1:0] t_ccd_l_wr;
    logic [TIM_W-1:0] t_wr;
    logic [TIM_W-1:0] t_rtp;
    logic [TIM_W-1:0] t_rtw;
    logic [TIM_W-1:0] t_wtr_s;
    logic [TIM_W-1:0] t_wtr_l;
    logic [TIM_W-1:0] t_rtrs;
    logic [TIM_W-1:0] t_rdrd_dr;
    logic [TIM_W-1:0] t_wrwr_dr;
    logic [TIM_W-1:0] t_rdwr_dr;
    logic [TIM_W-1:0] t_wrrd_dr;
    logic [TIM_W-1:0] t_rfc1;
    logic [TIM_W-1:0] t_rfcsb;
    logic [TIM_W-1:0] t_rrefd;
    logic [TIM_W-1:0] t_rfm;
    logic [CYC_W-1:0] t_refi;      // controller cycles
    logic [3:0]       t_wrdata;    // controller cycles, WR to o_dfi_wrdata_en
    logic [3:0]       t_rddata_en; // controller cycles, RD to o_dfi_rddata_en
  } timing_cfg_t;

  // DDR5-5600, 16 Gb x8
  localparam timing_cfg_t TIMING_RESET = '{
    t_rcd:       11'd45,
    t_rp:        11'd45,
    t_ras:       11'd90,
    t_rc:        11'd135,
    t_cl:        11'd46,
    t_cwl:       11'd44,
    t_rrd_s:     11'd8,
    t_rrd_l:     11'd14,
    t_faw:       11'd38,
    t_ccd_s:     11'd8,
    t_ccd_l:     11'd14,
    t_ccd_l_wr:  11'd56,
    t_wr:        11'd84,
    t_rtp:       11'd21,
    t_rtw:       11'd14,
    t_wtr_s:     11'd7,
    t_wtr_l:     11'd28,
    t_rtrs:      11'd2,
    t_rdrd_dr:   11'd10,
    t_wrwr_dr:   11'd10,
    t_rdwr_dr:   11'd12,
    t_wrrd_dr:   11'd8,
    t_rfc1:      11'd826,
    t_rfcsb:     11'd364,
    t_rrefd:     11'd22,
    t_rfm:       11'd980,
    t_refi:      16'd1365,
    t_wrdata:    4'd5,
    t_rddata_en: 4'd5
  };

  // ===========================================================================
  // Global control (live values)
  // ===========================================================================
  localparam int PRD_ROT_W   = 4;
  localparam int PRD_PHASE_W = 3;
  localparam int QUOTA_W     = 8;

  typedef enum logic [1:0] {
    RFM_CNT_1 = 2'd0,
    RFM_CNT_2 = 2'd1,
    RFM_CNT_4 = 2'd2
  } rfm_cnt_e;

  typedef struct packed {
    logic             enable;         // scheduling on
    logic             ref_enable;     // refresh on
    logic             ref_same_bank;  // REFsb instead of REFab
    logic             periodic;       // live response mode
    logic [2:0]       ref_postpone;   // postponement limit, at most 4
    logic [2:0]       ref_pullin;     // pull-in limit, at most 4
    logic [5:0]       stop_bound;     // ACT stop bound after ALERT, cycles
    rfm_cnt_e         rfm_count;      // RFMab per rank per episode or period
    logic [7:0]       abo_settle;     // ALERT_n settle time, cycles
    logic [WQ_CNT_W-1:0] wq_high;     // write high watermark
    logic [WQ_CNT_W-1:0] wq_low;      // write low watermark
    logic [CYC_W-1:0] rd_idle;        // read idle time before write mode, cycles
    logic [WQ_CNT_W-1:0] wr_full_margin; // o_wr_domain_full margin
    logic [CYC_W-1:0] prd_period;     // periodic RFM period, cycles
    logic [7:0]       prd_quiet;      // periodic quiet window, cycles
    logic [7:0]       prd_act_cap;    // periodic ACT cap per bank per period
    logic [PRD_ROT_W-1:0] prd_rot_len; // periodic rotation length in RFM periods, 1 to 8
  } ctrl_cfg_t;

  // ===========================================================================
  // Per-domain configuration (live values)
  // ===========================================================================
  localparam int WEIGHT_W = 8;
  localparam int BUDGET_W = 8;

  typedef struct packed {
    logic                enable;
    logic [WEIGHT_W-1:0] weight;
    logic [RQ_CNT_W-1:0] rd_cap;
    logic [WQ_CNT_W-1:0] wr_cap;
    logic [BUDGET_W-1:0] budget;      // 0 means no budget
    logic [CYC_W-1:0]    starve;      // cycles
    logic [QUOTA_W-1:0]  prd_quota;   // periodic ACTs per bank per RFM period, at least 1
    logic [PRD_PHASE_W-1:0] prd_phase; // periodic rotation phase
  } dom_cfg_t;

  // The phase resets to the domain index modulo PRD_ROT_RESET, set by the CSRs
  localparam int PRD_ROT_RESET = 4;

  localparam dom_cfg_t DOM_CFG_RESET = '{
    enable: 1'b1,
    weight: 8'd1,
    rd_cap: RQ_CNT_W'(16),
    wr_cap: WQ_CNT_W'(8),
    budget: 8'd0,
    starve: 16'd1024,
    prd_quota: 8'd1,
    prd_phase: 3'd0
  };

  // ===========================================================================
  // Queue entry state seen by the scheduler and the issue stage
  // ===========================================================================
  typedef struct packed {
    logic                 pending;   // valid, no error, column command not yet issued
    domain_t              domain;
    domain_t              charge;    // domain whose budget and counters an ACT is charged to
    bank_idx_t            bank;
    logic [ROW_W-1:0]     row;
    logic [COL_BURST_W-1:0] col;
    logic                 row_hit;   // bank open at this entry's row
    logic                 row_miss;  // bank open at another row
    logic                 order_ok;  // every same-block link satisfied
    logic                 throttle;  // domain at its activation budget in this bank
    logic                 urgent;    // write with a younger read waiting on it
    logic                 starving;  // waited past its domain's threshold
  } entry_t;

  // ===========================================================================
  // Grants from the scheduler to the issue stage
  // ===========================================================================
  typedef struct packed {
    logic                   valid;
    logic                   is_write;
    logic [ENTRY_IDX_W-1:0] entry;
    logic                   auto_pre;
  } col_grant_t;

  typedef struct packed {
    logic                   valid;
    logic                   is_act;    // ACT, else PRE
    logic                   is_write;
    logic [ENTRY_IDX_W-1:0] entry;
  } row_grant_t;

  // ===========================================================================
  // Per-bank readiness for the issue cycle SCHED_LOOKAHEAD ahead
  // ===========================================================================
  typedef struct packed {
    logic [NUM_BANKS-1:0] act;   // ACT at ROW_PHASE
    logic [NUM_BANKS-1:0] pre;   // PRE at ROW_PHASE
    logic [NUM_BANKS-1:0] rd;    // RD/RDA at COL_PHASE
    logic [NUM_BANKS-1:0] wr;    // WR/WRA at COL_PHASE
  } bank_ready_t;

  typedef struct packed {
    logic [NUM_RANKS-1:0] prea;   // PREA at ROW_PHASE
    logic [NUM_RANKS-1:0] refab;  // REFab at ROW_PHASE
    logic [NUM_RANKS-1:0] rfmab;  // RFMab at ROW_PHASE
    logic [NUM_BANKS-1:0] refsb;  // REFsb of this bank's set at ROW_PHASE, per bank
    logic [NUM_BANKS-1:0] presb;  // PREsb of this bank's set at ROW_PHASE, per bank
  } rank_ready_t;

  // ===========================================================================
  // APB register map (byte addresses)
  // ===========================================================================
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_APPLY       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_MODE        = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED       = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_RDIDLE      = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ABO         = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_REF         = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_PRD_PERIOD  = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_PRD_CFG     = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_PRD_ROT     = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ID          = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_BASE = 12'h040;   // 29 words, order of timing_cfg_t
  localparam int                    NUM_TIMING_REGS = 29;
  localparam logic [APB_ADDR_W-1:0] REG_DOM_BASE    = 12'h200;   // 16 x 0x20
  localparam logic [APB_ADDR_W-1:0] REG_DOM_STRIDE  = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE    = 12'h400;   // 16 x 0x40
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STRIDE  = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_GCNT_BASE   = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h485A_0100;

endpackage
