// =============================================================================
// hz_refresh_seq.sv : maintenance sequencer for one rank
// =============================================================================

module hz_refresh_seq
  import hz_pkg::*;
  import hz_refresh_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic     [TIM_W-1:0] i_t_rfc1,
    input logic     [TIM_W-1:0] i_t_rfcsb,
    input logic     [TIM_W-1:0] i_t_rfm,
    input logic                 i_quiet_done,
    input rfm_cnt_e             i_rfm_count,

    // Demand refresh from the policy
    input logic            i_ref_start,
    input logic            i_ref_force,
    input logic            i_ref_abort,
    input logic            i_ref_off,
    input logic            i_ref_same_bank,
    input logic [BA_W-1:0] i_ref_ba,

    // Demand RFM from the ABO engine
    input logic i_rfm_req,

    // Scheduled commands
    input logic i_sched_quiet,
    input logic i_sched_col_stop,
    input logic i_sched_prea,
    input logic i_slot_rfm,
    input logic i_slot_ref,

    // Readiness of this rank for the bus three cycles ahead
    input logic                      i_rdy_prea,
    input logic                      i_rdy_refab,
    input logic                      i_rdy_rfmab,
    input logic [  BANKS_PER_BG-1:0] i_rdy_refsb,
    input logic [  BANKS_PER_BG-1:0] i_rdy_presb,
    input logic [BANKS_PER_RANK-1:0] i_bank_open,
    input logic [BANKS_PER_RANK-1:0] i_bank_opened,

    // Arbitration
    output seq_req_t o_req,
    input  logic     i_grant,

    // Blocks and status
    output logic                      o_act_block,
    output logic                      o_col_block,
    output logic [BANKS_PER_RANK-1:0] o_bank_block,
    output logic                      o_rfm_busy,
    output logic                      o_rfm_demand_busy,
    output logic                      o_rfm_owed,
    output logic                      o_rfm_arm,
    output logic                      o_ready,
    output logic                      o_idle,
    output logic                      o_in_refresh,
    output logic                      o_ref_hold,
    output logic                      o_ref_defer,
    output logic                      o_ref_done,
    output logic                      o_slot_ref_done,
    output logic                      o_slot_late
);

  // ===========================================================================
  // State
  // ===========================================================================
  seq_state_e                      state_r;
  seq_state_e                      state_nxt;
  seq_job_e                        job_r;
  seq_job_e                        job_nxt;
  logic       [   SEQ_COUNT_W-1:0] count_r;
  logic       [   SEQ_COUNT_W-1:0] count_nxt;
  cmd_e                            last_cmd_r;
  cmd_e                            last_cmd_nxt;
  logic       [          BA_W-1:0] ba_r;
  logic       [          BA_W-1:0] ba_nxt;
  logic                            init_pre_r;
  logic                            init_pre_nxt;

  logic                            act_block_r;
  logic                            act_block_nxt;
  logic                            col_block_r;
  logic                            col_block_nxt;
  logic       [BANKS_PER_RANK-1:0] bank_block_r;
  logic       [BANKS_PER_RANK-1:0] bank_block_nxt;

  logic       [    RFM_OWED_W-1:0] rfm_owed_r;
  logic       [    RFM_OWED_W-1:0] rfm_owed_nxt;
  logic                            rfm_go_r;
  logic                            rfm_go_nxt;
  logic       [    RULE_CYC_W-1:0] rfm_timer_r;
  logic       [    RULE_CYC_W-1:0] rfm_timer_nxt;
  logic       [    RULE_CYC_W-1:0] demand_timer_r;
  logic       [    RULE_CYC_W-1:0] demand_timer_nxt;
  logic       [    RULE_CYC_W-1:0] ref_timer_r;
  logic       [    RULE_CYC_W-1:0] ref_timer_nxt;

  logic       [    RFM_OWED_W-1:0] slot_rfm_owed_r;
  logic       [    RFM_OWED_W-1:0] slot_rfm_owed_nxt;
  logic                            slot_ref_owed_r;
  logic                            slot_ref_owed_nxt;
  logic                            slot_ref_first_r;
  logic                            slot_ref_first_nxt;
  logic       [    RULE_CYC_W-1:0] slot_timer_r;
  logic       [    RULE_CYC_W-1:0] slot_timer_nxt;

  // ===========================================================================
  // Bank sets
  // ===========================================================================
  function automatic logic [BANKS_PER_RANK-1:0] bank_set(logic [BA_W-1:0] ba);
    logic [BANKS_PER_RANK-1:0] mask;
    for (int bg = 0; bg < NUM_BG; bg++) begin
      for (int b = 0; b < BANKS_PER_BG; b++) begin
        mask[bg*BANKS_PER_BG+b] = (BA_W'(unsigned'(b)) == ba);
      end
    end
    return mask;
  endfunction

  logic                    any_open;
  logic                    any_opened;
  logic                    set_opened;
  logic [BANKS_PER_BG-1:0] set_open;

  always_comb begin
    any_open   = |i_bank_open;
    any_opened = |i_bank_opened;
    for (int ba = 0; ba < BANKS_PER_BG; ba++) begin
      set_open[ba] = 1'b0;
      for (int bg = 0; bg < NUM_BG; bg++) begin
        set_open[ba] = set_open[ba] | i_bank_open[bg*BANKS_PER_BG+ba];
      end
    end
    set_opened = |(i_bank_opened & bank_set(ba_r));
  end

  // ===========================================================================
  // Command choice
  // ===========================================================================
  logic     rfm_arm;
  logic     rfm_drain;
  logic     ref_hold;
  logic     ref_yield;
  logic     ref_go;
  logic     ref_drop;
  logic     rfm_go;
  logic     slot_pending;
  logic     slot_head_ref;
  logic     slot_head_rfm;
  seq_req_t req;

  // The first request pulse of an episode arms the rank, the second one
  // (when activations stop) lets it drain
  assign rfm_arm = i_rfm_req && (rfm_owed_r == '0);
  assign rfm_drain = i_rfm_req && (rfm_owed_r != '0);
  assign ref_hold = (rfm_owed_r != '0) || i_rfm_req;

  // A forced refresh is at the postponement limit and started with no RFM owed,
  // so RFMs of a later episode wait behind it
  assign ref_yield = ref_hold && !i_ref_force;
  assign ref_go = i_ref_start && !ref_yield;
  // Periodic mode issues no demand refresh, so a job not yet decided is dropped
  assign ref_drop = i_ref_off && !ref_yield;
  assign rfm_go = (rfm_owed_r != '0) && (rfm_go_r || rfm_drain) && !i_ref_force;
  assign slot_pending = slot_ref_owed_r || (slot_rfm_owed_r != '0);

  hz_refresh_seq_cmd u_cmd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue         (state_r == SEQ_ISSUE),
      .i_job           (job_r),
      .i_ba            (ba_r),
      .i_init_pre      (init_pre_r),
      .i_rfm_go        (rfm_go_r),
      .i_rfm_release   (rfm_go),
      .i_ref_yield     (ref_yield || ref_drop),
      .i_slot_ref_owed (slot_ref_owed_r),
      .i_slot_ref_first(slot_ref_first_r),
      .i_slot_rfm_owed (slot_rfm_owed_r),
      .i_slot_ref      (i_slot_ref),
      .i_slot_rfm      (i_slot_rfm),
      .i_sched_prea    (i_sched_prea),
      .i_any_open      (any_open),
      .i_set_open      (set_open),
      .i_rdy_prea      (i_rdy_prea),
      .i_rdy_refab     (i_rdy_refab),
      .i_rdy_rfmab     (i_rdy_rfmab),
      .i_rdy_refsb     (i_rdy_refsb),
      .i_rdy_presb     (i_rdy_presb),
      .o_req           (req),
      .o_slot_head_ref (slot_head_ref),
      .o_slot_head_rfm (slot_head_rfm)
  );

  assign o_req = req;

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic                  granted;
  logic                  granted_ref;
  logic                  granted_rfm;
  logic                  granted_slot;
  logic [RULE_CYC_W-1:0] ref_window;

  assign granted = i_grant && req.valid;
  assign granted_ref = granted && ((req.cmd == CMD_REFAB) || (req.cmd == CMD_REFSB));
  assign granted_rfm = granted && (req.cmd == CMD_RFMAB);
  assign granted_slot = granted && (job_r == JOB_SLOT) &&
                        ((req.cmd == CMD_REFAB) || (req.cmd == CMD_RFMAB));
  assign ref_window = nck_to_cycles((req.cmd == CMD_REFSB) ? i_t_rfcsb : i_t_rfc1);

  always_comb begin
    state_nxt          = state_r;
    job_nxt            = job_r;
    count_nxt          = count_r;
    last_cmd_nxt       = last_cmd_r;
    ba_nxt             = ba_r;
    init_pre_nxt       = init_pre_r;
    act_block_nxt      = act_block_r;
    col_block_nxt      = col_block_r;
    bank_block_nxt     = bank_block_r;
    rfm_owed_nxt       = rfm_owed_r;
    rfm_go_nxt         = rfm_go_r;
    slot_rfm_owed_nxt  = slot_rfm_owed_r;
    slot_ref_owed_nxt  = slot_ref_owed_r;
    slot_ref_first_nxt = slot_ref_first_r;

    // Timers
    rfm_timer_nxt      = (rfm_timer_r != '0) ? rfm_timer_r - 1'b1 : '0;
    demand_timer_nxt   = (demand_timer_r != '0) ? demand_timer_r - 1'b1 : '0;
    ref_timer_nxt      = (ref_timer_r != '0) ? ref_timer_r - 1'b1 : '0;
    slot_timer_nxt     = (slot_timer_r != '0) ? slot_timer_r - 1'b1 : '0;

    // Demand RFM bookkeeping
    if (rfm_arm) begin
      rfm_owed_nxt = rfm_count_value(i_rfm_count);
      rfm_go_nxt   = 1'b0;
    end
    if (rfm_drain) begin
      rfm_go_nxt = 1'b1;
    end

    // Scheduled slots that cannot be decided in their own cycle wait
    if (i_slot_ref && !(granted_slot && slot_head_ref && !slot_pending)) begin
      slot_ref_owed_nxt  = 1'b1;
      slot_ref_first_nxt = (slot_rfm_owed_r == '0);
    end
    if (i_slot_rfm) begin
      if (granted_slot && slot_head_rfm && !slot_pending) begin
        slot_rfm_owed_nxt = rfm_count_value(i_rfm_count) - 1'b1;
      end else begin
        slot_rfm_owed_nxt = rfm_count_value(i_rfm_count);
      end
    end
    if (granted_slot && slot_pending) begin
      if (slot_head_ref) begin
        slot_ref_owed_nxt = 1'b0;
      end else begin
        slot_rfm_owed_nxt = slot_rfm_owed_r - 1'b1;
      end
    end

    if (granted_rfm) begin
      rfm_timer_nxt = RULE_CYC_W'(unsigned'(MAINT_LATENCY - 1)) + nck_to_cycles(i_t_rfm);
      if (job_r == JOB_RFM) begin
        demand_timer_nxt = rfm_timer_nxt;
        rfm_owed_nxt     = rfm_owed_r - 1'b1;
        if (rfm_owed_r == RFM_OWED_W'(1'b1)) begin
          rfm_go_nxt = 1'b0;
        end
      end
    end
    // A zero tRFC1 or tRFCsb leaves no window
    if (granted_ref) begin
      ref_timer_nxt = (ref_window != '0) ? ref_window - 1'b1 : '0;
    end
    if (granted_slot) begin
      slot_timer_nxt = RULE_CYC_W'(unsigned'(MAINT_LATENCY - 1)) +
          nck_to_cycles((req.cmd == CMD_REFAB) ? i_t_rfc1 : i_t_rfm);
    end

    // A REFsb also gates ACTs to the other bank sets (tRREFD), and stage 1 cannot
    // see it until readiness does. Block the whole rank while it settles.
    if (granted && (req.cmd == CMD_REFSB)) begin
      act_block_nxt = 1'b1;
    end

    case (state_r)
      // Hold everything until the longest DRAM operation is over
      SEQ_QUIET: begin
        if (i_quiet_done) begin
          state_nxt = SEQ_ISSUE;
          job_nxt   = JOB_INIT;
        end
      end

      // A demand episode still in force goes ahead of the grid, which then
      // issues late. A scheduled window stops activations only, and so does
      // a refresh, until the rows it opened have had their column.
      SEQ_IDLE: begin
        count_nxt = '0;
        if (rfm_go) begin
          state_nxt     = SEQ_COVER;
          job_nxt       = JOB_RFM;
          act_block_nxt = 1'b1;
          col_block_nxt = 1'b1;
        end else if (slot_pending || i_slot_ref || i_slot_rfm ||
                     (i_sched_quiet && i_sched_col_stop)) begin
          state_nxt     = SEQ_COVER;
          job_nxt       = JOB_SLOT;
          act_block_nxt = 1'b1;
          col_block_nxt = 1'b1;
        end else if (i_sched_quiet) begin
          state_nxt     = SEQ_HOLD;
          job_nxt       = JOB_SLOT;
          act_block_nxt = 1'b1;
        end else if (ref_go) begin
          state_nxt     = SEQ_HOLD;
          job_nxt       = i_ref_same_bank ? JOB_REFSB : JOB_REFAB;
          ba_nxt        = i_ref_ba;
          act_block_nxt = 1'b1;
        end
      end

      // Opened rows take their column before the rank or set is closed. A
      // forced refresh does not wait, and a claim of the other rank ends the
      // wait of a refresh that is not forced. A row still waiting after
      // HOLD_CYCLES (a write opened in read mode) makes the refresh give way,
      // so that the rank is not held without activations for long.
      SEQ_HOLD: begin
        if (int'(count_r) < HOLD_CYCLES) begin
          count_nxt = count_r + 1'b1;
        end
        case (job_r)
          JOB_SLOT: begin
            if (rfm_go) begin
              state_nxt     = SEQ_COVER;
              job_nxt       = JOB_RFM;
              count_nxt     = '0;
              col_block_nxt = 1'b1;
            end else if (i_sched_col_stop || slot_pending || i_slot_ref || i_slot_rfm) begin
              state_nxt     = SEQ_COVER;
              count_nxt     = '0;
              col_block_nxt = 1'b1;
            end else if (!i_sched_quiet) begin
              state_nxt     = SEQ_IDLE;
              job_nxt       = JOB_NONE;
              act_block_nxt = 1'b0;
            end
          end
          JOB_REFAB: begin
            if (ref_yield) begin
              state_nxt     = SEQ_COVER;
              job_nxt       = JOB_RFM;
              count_nxt     = '0;
              col_block_nxt = 1'b1;
            end else if ((i_ref_abort && !i_ref_force) || ref_drop) begin
              state_nxt     = SEQ_IDLE;
              job_nxt       = JOB_NONE;
              act_block_nxt = 1'b0;
            end else if (i_ref_force || ((int'(count_r) >= BLOCK_COVER) && !any_opened)) begin
              state_nxt     = SEQ_COVER;
              count_nxt     = '0;
              col_block_nxt = 1'b1;
            end else if (int'(count_r) == HOLD_CYCLES) begin
              state_nxt     = SEQ_IDLE;
              job_nxt       = JOB_NONE;
              act_block_nxt = 1'b0;
            end
          end
          JOB_REFSB: begin
            if (ref_yield || (i_ref_abort && !i_ref_force) || ref_drop) begin
              state_nxt     = SEQ_IDLE;
              job_nxt       = JOB_NONE;
              act_block_nxt = 1'b0;
            end else if (i_ref_force || ((int'(count_r) >= BLOCK_COVER) && !set_opened)) begin
              state_nxt      = SEQ_COVER;
              count_nxt      = '0;
              act_block_nxt  = 1'b0;
              bank_block_nxt = bank_set(ba_r);
            end else if (int'(count_r) == HOLD_CYCLES) begin
              state_nxt     = SEQ_IDLE;
              job_nxt       = JOB_NONE;
              act_block_nxt = 1'b0;
            end
          end
          JOB_NONE, JOB_INIT, JOB_RFM: begin
            state_nxt     = SEQ_IDLE;
            job_nxt       = JOB_NONE;
            act_block_nxt = 1'b0;
          end
          default: begin
            state_nxt     = SEQ_IDLE;
            job_nxt       = JOB_NONE;
            act_block_nxt = 1'b0;
          end
        endcase
      end

      // Blocks reach stage 1 now; readiness covers them BLOCK_COVER later
      SEQ_COVER: begin
        if ((ref_yield || ref_drop) && (job_r == JOB_REFSB)) begin
          state_nxt      = SEQ_IDLE;
          job_nxt        = JOB_NONE;
          bank_block_nxt = '0;
        end else if (ref_drop && (job_r == JOB_REFAB)) begin
          state_nxt     = SEQ_IDLE;
          job_nxt       = JOB_NONE;
          act_block_nxt = 1'b0;
          col_block_nxt = 1'b0;
        end else begin
          if (ref_yield && (job_r == JOB_REFAB)) begin
            job_nxt = JOB_RFM;
          end
          count_nxt = count_r + 1'b1;
          if (int'(count_r) == BLOCK_COVER - 1) begin
            state_nxt = SEQ_ISSUE;
          end
        end
      end

      SEQ_ISSUE: begin
        if (granted) begin
          state_nxt    = SEQ_SETTLE;
          count_nxt    = '0;
          last_cmd_nxt = req.cmd;
          if (job_r == JOB_INIT) begin
            init_pre_nxt = 1'b1;
          end
        end else begin
          case (job_r)
            JOB_INIT: begin
              if (init_pre_r && i_rdy_refab) begin
                state_nxt     = SEQ_IDLE;
                job_nxt       = JOB_NONE;
                act_block_nxt = 1'b0;
                col_block_nxt = 1'b0;
              end
            end
            JOB_REFAB: begin
              if (ref_yield) begin
                job_nxt = JOB_RFM;
              end else if (ref_drop) begin
                state_nxt     = SEQ_IDLE;
                job_nxt       = JOB_NONE;
                act_block_nxt = 1'b0;
                col_block_nxt = 1'b0;
              end
            end
            JOB_REFSB: begin
              if (ref_yield || ref_drop) begin
                state_nxt      = SEQ_IDLE;
                job_nxt        = JOB_NONE;
                bank_block_nxt = '0;
              end
            end
            JOB_SLOT: begin
              if (rfm_go) begin
                job_nxt = JOB_RFM;
              end else if (!i_sched_quiet && !slot_pending && !i_slot_ref && !i_slot_rfm) begin
                state_nxt     = SEQ_IDLE;
                job_nxt       = JOB_NONE;
                act_block_nxt = 1'b0;
                col_block_nxt = 1'b0;
              end
            end
            JOB_NONE, JOB_RFM: begin
              state_nxt = SEQ_ISSUE;
            end
            default: begin
              state_nxt = SEQ_ISSUE;
            end
          endcase
        end
      end

      // Wait until readiness has seen the command on the bus
      SEQ_SETTLE: begin
        count_nxt = count_r + 1'b1;
        if (int'(count_r) == SETTLE_CYCLES - 1) begin
          state_nxt = SEQ_ISSUE;
          case (job_r)
            JOB_RFM: begin
              if ((last_cmd_r == CMD_RFMAB) && (rfm_owed_r == '0)) begin
                state_nxt     = SEQ_IDLE;
                job_nxt       = JOB_NONE;
                act_block_nxt = 1'b0;
                col_block_nxt = 1'b0;
              end
            end
            JOB_REFAB: begin
              if (last_cmd_r == CMD_REFAB) begin
                state_nxt     = SEQ_IDLE;
                job_nxt       = JOB_NONE;
                act_block_nxt = 1'b0;
                col_block_nxt = 1'b0;
              end else if (ref_yield) begin
                job_nxt = JOB_RFM;
              end
            end
            JOB_REFSB: begin
              act_block_nxt = 1'b0;
              if ((last_cmd_r == CMD_REFSB) || ref_yield) begin
                state_nxt      = SEQ_IDLE;
                job_nxt        = JOB_NONE;
                bank_block_nxt = '0;
              end
            end
            JOB_NONE, JOB_INIT, JOB_SLOT: begin
              state_nxt = SEQ_ISSUE;
            end
            default: begin
              state_nxt = SEQ_ISSUE;
            end
          endcase
        end
      end

      default: begin
        state_nxt = SEQ_QUIET;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= SEQ_QUIET;
      job_r            <= JOB_NONE;
      count_r          <= '0;
      last_cmd_r       <= CMD_NOP;
      ba_r             <= '0;
      init_pre_r       <= 1'b0;
      act_block_r      <= 1'b1;
      col_block_r      <= 1'b1;
      bank_block_r     <= '0;
      rfm_owed_r       <= '0;
      rfm_go_r         <= 1'b0;
      rfm_timer_r      <= '0;
      demand_timer_r   <= '0;
      ref_timer_r      <= '0;
      slot_rfm_owed_r  <= '0;
      slot_ref_owed_r  <= 1'b0;
      slot_ref_first_r <= 1'b0;
      slot_timer_r     <= '0;
    end else begin
      state_r          <= state_nxt;
      job_r            <= job_nxt;
      count_r          <= count_nxt;
      last_cmd_r       <= last_cmd_nxt;
      ba_r             <= ba_nxt;
      init_pre_r       <= init_pre_nxt;
      act_block_r      <= act_block_nxt;
      col_block_r      <= col_block_nxt;
      bank_block_r     <= bank_block_nxt;
      rfm_owed_r       <= rfm_owed_nxt;
      rfm_go_r         <= rfm_go_nxt;
      rfm_timer_r      <= rfm_timer_nxt;
      demand_timer_r   <= demand_timer_nxt;
      ref_timer_r      <= ref_timer_nxt;
      slot_rfm_owed_r  <= slot_rfm_owed_nxt;
      slot_ref_owed_r  <= slot_ref_owed_nxt;
      slot_ref_first_r <= slot_ref_first_nxt;
      slot_timer_r     <= slot_timer_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_act_block = act_block_r;
  assign o_col_block = col_block_r;
  assign o_bank_block = bank_block_r;
  assign o_rfm_busy = (rfm_owed_r != '0) || (rfm_timer_r != '0);
  assign o_rfm_demand_busy = (rfm_owed_r != '0) || (demand_timer_r != '0);
  assign o_rfm_owed = (rfm_owed_r != '0);
  assign o_rfm_arm = rfm_arm;
  assign o_ready = (state_r != SEQ_QUIET) && (job_r != JOB_INIT);
  assign o_idle = (state_r == SEQ_IDLE);
  assign o_in_refresh = (job_r == JOB_REFAB) || (job_r == JOB_REFSB) || (ref_timer_r != '0);
  assign o_ref_hold   = (state_r == SEQ_HOLD) && ((job_r == JOB_REFAB) || (job_r == JOB_REFSB)) &&
                        (ref_timer_r == '0);
  assign o_ref_done = granted_ref && (job_r != JOB_SLOT);
  assign o_slot_ref_done = granted_slot && (req.cmd == CMD_REFAB);
  assign o_ref_defer  = (state_r == SEQ_HOLD) && ((job_r == JOB_REFAB) || (job_r == JOB_REFSB)) &&
                        (int'(count_r) == HOLD_CYCLES) && (state_nxt == SEQ_IDLE) && !ref_yield &&
                        !(i_ref_abort && !i_ref_force) && !ref_drop;

  // A slot is late when its command cannot be decided in the slot cycle and
  // no earlier scheduled command of this rank is waiting or still running.
  // Demand RFMs do not count as earlier commands.
  logic slot_collision;
  logic slot_on_time;

  assign slot_collision = slot_pending || (slot_timer_r != '0);
  assign slot_on_time   = (job_r == JOB_SLOT) && (state_r == SEQ_ISSUE) && req.valid &&
                          ((req.cmd == CMD_REFAB) || (req.cmd == CMD_RFMAB));
  assign o_slot_late = (i_slot_rfm || i_slot_ref) && !slot_collision && !slot_on_time;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Commands go out only once the blocks cover the pipeline
  a_issue_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req.valid |-> (state_r == SEQ_ISSUE));
  a_rank_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    (req.valid && (req.cmd != CMD_REFSB) &&
                                     (req.cmd != CMD_PRESB))
                                    |-> (act_block_r && col_block_r &&
                                         $past(
      act_block_r, BLOCK_COVER
  ) && $past(
      col_block_r, BLOCK_COVER
  )));
  a_set_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   (req.valid && ((req.cmd == CMD_REFSB) ||
                                                  (req.cmd == CMD_PRESB)))
                                   |-> (bank_block_r[int'(req.ba)] &&
                                        ($past(
      bank_block_r, BLOCK_COVER
  ) == bank_block_r)));

  // No demand refresh goes ahead of owed RFMs unless it is forced
  a_rfm_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                 (granted_ref && (job_r != JOB_SLOT)) |-> !ref_yield);

  // Stage 1 evaluations for the three bus cycles after a REFsb cannot see it
  a_refsb_rank_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                           (granted && (req.cmd == CMD_REFSB))
                                           |=> o_act_block [* SETTLE_CYCLES]);

  // A refresh that is not forced closes no row that still waits for its column
  a_opened_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (req.valid && (req.cmd == CMD_PREA) && (job_r == JOB_REFAB) &&
                                      !i_ref_force) |-> !any_opened);
  a_set_opened_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         (req.valid && (req.cmd == CMD_PRESB) && !i_ref_force)
                                         |-> !set_opened);

  // Activations stop ahead of columns
  a_hold_columns_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         (state_r == SEQ_HOLD) |-> (act_block_r && !col_block_r &&
                                                                    (bank_block_r == '0)));

  // Settle covers the command latency
  a_settle_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                  granted |=> (state_r == SEQ_SETTLE) [* SETTLE_CYCLES]);
`endif

endmodule
