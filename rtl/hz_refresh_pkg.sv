// =============================================================================
// hz_refresh_pkg.sv : maintenance sequencer and ABO engine types
// =============================================================================

package hz_refresh_pkg;

  import hz_pkg::*;

  // ===========================================================================
  // Fixed intervals
  // ===========================================================================

  // Largest tRFC1 or tRFM that the timing registers can hold, in cycles
  localparam int RESET_QUIET_CYCLES = ((1 << TIM_W) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  localparam int QUIET_W = $clog2(RESET_QUIET_CYCLES + 1);

  // A maintenance command decided in cycle x is on the bus in x + 3 and
  // covered by readiness sampled from x + 4 on
  localparam int MAINT_LATENCY = 3;
  localparam int SETTLE_CYCLES = MAINT_LATENCY;

  // Long rule timers in cycles (nCK / 8 rounded up, plus the pipeline)
  localparam int RULE_CYC_W = TIM_W - 3 + 2;

  // First RFM after ALERT_n falls, and the largest stop bound that keeps it
  localparam int ALERT_BOUND = 63;
  localparam int STOP_BOUND_MAX = 34;
  localparam int STOP_W = 6;
  localparam int SETTLE_W = 8;

  // Cycles from both ranks leaving tRFM to a follow-on request, beyond the
  // settle time
  localparam int ABO_DECIDE_CYCLES = 3;

  // Refresh debt in units of one REFab (or four REFsb), signed
  localparam int DEBT_W = 5;
  localparam int REF_LIMIT_MAX = 4;

  // Longest wait of a refresh for opened rows before it gives way, counted
  // from the activation block
  localparam int HOLD_CYCLES = 20;
  localparam int SEQ_COUNT_W = 5;

  // Drain, cover and settle cycles added to the forced-refresh window
  localparam int FORCE_MARGIN_CYCLES = 64;

  // RFMs owed by one rank
  localparam int RFM_OWED_W = 3;

  function automatic logic [RFM_OWED_W-1:0] rfm_count_value(rfm_cnt_e count);
    case (count)
      RFM_CNT_1: return RFM_OWED_W'(unsigned'(1));
      RFM_CNT_2: return RFM_OWED_W'(unsigned'(2));
      RFM_CNT_4: return RFM_OWED_W'(unsigned'(4));
      default:   return RFM_OWED_W'(unsigned'(1));
    endcase
  endfunction

  // Cycles from a command at ROW_PHASE to the first cycle at which the same
  // rule no longer gates a ROW_PHASE command: ceil(nck / 8)
  function automatic logic [RULE_CYC_W-1:0] nck_to_cycles(logic [TIM_W-1:0] nck);
    logic [TIM_W:0] rounded;
    rounded = {1'b0, nck} + (TIM_W + 1)'(unsigned'(NCK_PER_CYCLE - 1));
    return RULE_CYC_W'(rounded >> 3);
  endfunction

  // ===========================================================================
  // Sequencer jobs and request classes
  // ===========================================================================
  typedef enum logic [2:0] {
    JOB_NONE  = 3'd0,
    JOB_INIT  = 3'd1,  // post-reset PREA and tRP
    JOB_RFM   = 3'd2,  // demand RFMab burst
    JOB_REFAB = 3'd3,
    JOB_REFSB = 3'd4,
    JOB_SLOT  = 3'd5   // scheduled RFMab or REFab
  } seq_job_e;

  typedef enum logic [2:0] {
    SEQ_QUIET  = 3'd0,
    SEQ_IDLE   = 3'd1,
    SEQ_HOLD   = 3'd2,  // activations stopped, columns still open
    SEQ_COVER  = 3'd3,
    SEQ_ISSUE  = 3'd4,
    SEQ_SETTLE = 3'd5
  } seq_state_e;

  // Arbitration between the two sequencers, highest first
  typedef enum logic [1:0] {
    CLASS_REF  = 2'd0,
    CLASS_INIT = 2'd1,
    CLASS_RFM  = 2'd2,
    CLASS_SLOT = 2'd3
  } req_class_e;

  typedef struct packed {
    logic            valid;
    logic            grid;   // part of a scheduled command
    req_class_e      prio;
    cmd_e            cmd;
    logic [BA_W-1:0] ba;
  } seq_req_t;

  // ===========================================================================
  // Activation count RAM: one word per (domain bit 3, bank), eight lanes
  // ===========================================================================
  localparam int COUNT_W = 8;
  localparam int COUNT_LANE_W = 3;
  localparam int COUNT_LANES = 1 << COUNT_LANE_W;
  localparam int COUNT_WORD_W = COUNT_LANES * COUNT_W;
  localparam int COUNT_WORDS = NUM_DOMAINS * NUM_BANKS / COUNT_LANES;

  typedef logic [$clog2(COUNT_WORDS)-1:0] count_addr_t;

  function automatic count_addr_t count_addr(domain_t domain, bank_idx_t bank);
    return count_addr_t'(int'(domain) / COUNT_LANES * NUM_BANKS + int'(bank));
  endfunction

endpackage
