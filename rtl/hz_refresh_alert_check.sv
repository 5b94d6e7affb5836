// =============================================================================
// hz_refresh_alert_check.sv : ALERT-to-RFM bound of one rank
// =============================================================================

module hz_refresh_alert_check
  import hz_pkg::*;
  import hz_refresh_pkg::*;
#(
    parameter int RANK = 0
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_arm,
    input logic                 i_ready,
    input logic                 i_forced,
    input logic                 i_same_bank,
    input logic    [STOP_W-1:0] i_stop_bound,
    input timing_cfg_t          i_timing,
    input issued_t              i_issued1
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Steps of the first rule that do not depend on the timing registers. In
  // same-bank mode a REFsb job command decided just before the arm keeps the
  // sequencer busy, so the blocks reach stage 1 as late as four cycles after it.
  localparam int DETECT_CYCLES = 3;
  localparam int LAST_COMMAND = 2;
  localparam int ARBITRATION_LOSS = 1;
  localparam logic [RULE_CYC_W-1:0] STOP_MIN = RULE_CYC_W'(2'd2);
  localparam logic [RULE_CYC_W-1:0] STOP_MIN_SAME_BANK = RULE_CYC_W'(3'd4);
  localparam logic [RULE_CYC_W-1:0] FIXED_LEFT =
      RULE_CYC_W'(unsigned'(LAST_COMMAND + ARBITRATION_LOSS - 1));

  // The first command of a sequencer job is on the bus at least four cycles
  // after the last scheduler command, and each further one at least four
  // cycles after the one before
  localparam logic [RULE_CYC_W-1:0] STEP_MIN = RULE_CYC_W'(unsigned'(SETTLE_CYCLES + 1));

  // Bus cycles from the last command of one sequencer job to the first of the
  // next. Shorter refresh and RFM times fall outside the rules.
  localparam logic [RULE_CYC_W-1:0] JOB_GAP =
      RULE_CYC_W'(unsigned'(SETTLE_CYCLES + BLOCK_COVER + 2));

  localparam int DRAIN_W = TIM_W + 2;
  localparam logic [DRAIN_W-1:0] BURST_NCK = DRAIN_W'(unsigned'(NCK_PER_CYCLE));
  localparam logic [DRAIN_W-1:0] ROUND_NCK = DRAIN_W'(unsigned'(NCK_PER_CYCLE - 1));

  function automatic logic [RULE_CYC_W-1:0] max_cycles(logic [RULE_CYC_W-1:0] a,
                                                       logic [RULE_CYC_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Rule times in cycles
  // ===========================================================================
  logic [RULE_CYC_W-1:0] rfc1_cycles;
  logic [RULE_CYC_W-1:0] rfcsb_cycles;
  logic [RULE_CYC_W-1:0] rfm_cycles;
  logic [RULE_CYC_W-1:0] rp_cycles;
  logic [   DRAIN_W-1:0] drain_nck;
  logic [RULE_CYC_W-1:0] drain_cycles;
  logic [RULE_CYC_W-1:0] stop_cycles;
  logic [RULE_CYC_W-1:0] sum_left;
  logic                  rules_hold;

  assign rfc1_cycles  = nck_to_cycles(i_timing.t_rfc1);
  assign rfcsb_cycles = nck_to_cycles(i_timing.t_rfcsb);
  assign rfm_cycles   = nck_to_cycles(i_timing.t_rfm);
  assign rp_cycles    = max_cycles(nck_to_cycles(i_timing.t_rp), STEP_MIN);
  assign drain_nck    = DRAIN_W'(i_timing.t_cwl) + BURST_NCK + DRAIN_W'(i_timing.t_wr);
  assign drain_cycles = max_cycles(RULE_CYC_W'((drain_nck + ROUND_NCK) >> 3), STEP_MIN);
  assign stop_cycles  = max_cycles(RULE_CYC_W'(i_stop_bound),
                                   i_same_bank ? STOP_MIN_SAME_BANK : STOP_MIN);

  // First rule, counted from the cycle after the arm
  assign sum_left = stop_cycles + FIXED_LEFT + drain_cycles + rp_cycles;

  // A second RFMab of the other rank R + 1 cycles after its first would cost
  // this rank a second arbitration loss
  assign rules_hold = (rfc1_cycles >= JOB_GAP) && (rfcsb_cycles >= JOB_GAP) &&
                      (rfm_cycles >= JOB_GAP) && (rfm_cycles >= rp_cycles + RULE_CYC_W'(2'd2));

  // ===========================================================================
  // Bus decode
  // ===========================================================================
  logic                  maint_cmd;
  logic                  rank_cmd;
  logic                  bus_rfm;
  logic                  other_rfm;
  logic                  bus_ref;
  logic                  bus_refab;
  logic [RULE_CYC_W-1:0] ref_cycles;

  assign maint_cmd = i_issued1.slot.valid && !i_issued1.from_queue;
  assign rank_cmd = maint_cmd && (i_issued1.slot.rank == RANK_W'(unsigned'(RANK)));
  assign bus_rfm = rank_cmd && (i_issued1.slot.cmd == CMD_RFMAB);
  assign other_rfm = maint_cmd && !rank_cmd && (i_issued1.slot.cmd == CMD_RFMAB);
  assign bus_refab = rank_cmd && (i_issued1.slot.cmd == CMD_REFAB);
  assign bus_ref = bus_refab || (rank_cmd && (i_issued1.slot.cmd == CMD_REFSB));
  assign ref_cycles = bus_refab ? rfc1_cycles : rfcsb_cycles;

  // ===========================================================================
  // Refresh and RFM in progress
  // ===========================================================================

  // Cycles until an RFMab at ROW_PHASE is legal after the rank's last REF
  logic [RULE_CYC_W-1:0] ref_busy_r;
  logic                  ref_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_busy_r <= '0;
      ref_set_r  <= 1'b0;
    end else if (bus_ref) begin
      ref_busy_r <= (ref_cycles != '0) ? ref_cycles - 1'b1 : '0;
      ref_set_r  <= !bus_refab;
    end else if (ref_busy_r != '0) begin
      ref_busy_r <= ref_busy_r - 1'b1;
    end
  end

  // Cycles until the next RFMab is legal after the last RFMab of this rank
  // and of the other rank
  logic [RULE_CYC_W-1:0] rfm_busy_r;
  logic [RULE_CYC_W-1:0] other_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfm_busy_r   <= '0;
      other_busy_r <= '0;
    end else begin
      if (bus_rfm) begin
        rfm_busy_r <= (rfm_cycles != '0) ? rfm_cycles - 1'b1 : '0;
      end else if (rfm_busy_r != '0) begin
        rfm_busy_r <= rfm_busy_r - 1'b1;
      end
      if (other_rfm) begin
        other_busy_r <= (rfm_cycles != '0) ? rfm_cycles - 1'b1 : '0;
      end else if (other_busy_r != '0) begin
        other_busy_r <= other_busy_r - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Watch from the episode start to the first RFMab of the rank
  // ===========================================================================
  logic                  watch_r;
  logic [RULE_CYC_W-1:0] left_r;
  logic [RULE_CYC_W-1:0] left_nxt;
  logic [           1:0] age_r;
  logic                  forced_r;
  logic [           1:0] tail_r;
  logic                  exempt;
  logic                  early;
  logic                  slot_rfm;
  logic                  other_slot_rfm;
  logic [RULE_CYC_W-1:0] close_extra;
  logic [RULE_CYC_W-1:0] rfm_left;
  logic [RULE_CYC_W-1:0] ref_left;
  logic                  ref_set;
  logic [RULE_CYC_W-1:0] arm_left;

  // A REFab in progress at the start delays the RFM until its tRFC1 ends. A
  // REFsb in progress and a forced claim add a PREA and tRP after the REF,
  // because a REFsb leaves the other bank sets open. A scheduled RFMab still
  // in its tRFM at the start delays the rank's demand RFM until the tRFM ends.
  // An RFMab on the bus before the start plus MAINT_LATENCY was decided before
  // the arm, so it is the slot command of a quiet window and not the episode's
  // own. It does not end the watch and is treated as still in its tRFM.
  assign early          = (int'(age_r) < MAINT_LATENCY);
  assign slot_rfm       = bus_rfm && early;
  assign other_slot_rfm = other_rfm && early;
  assign close_extra    = rp_cycles + 1'b1;
  assign rfm_left       = max_cycles(sum_left, bus_rfm ? rfm_cycles : rfm_busy_r);
  assign ref_left       = bus_ref ? ref_cycles : ref_busy_r;
  assign ref_set        = bus_ref ? !bus_refab : ref_set_r;

  always_comb begin
    arm_left = rfm_left;
    if (i_forced || ref_set) begin
      arm_left = max_cycles(arm_left, ref_left + close_extra);
    end else begin
      arm_left = max_cycles(arm_left, ref_left);
    end

    left_nxt = (left_r != '0) ? left_r - 1'b1 : '0;
    if (bus_ref && (forced_r || (early && !bus_refab))) begin
      left_nxt = max_cycles(left_nxt, ref_cycles + close_extra);
    end else if (bus_refab && early) begin
      left_nxt = max_cycles(left_nxt, ref_cycles);
    end
    if (slot_rfm) begin
      left_nxt = max_cycles(left_nxt, rfm_cycles);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r  <= 1'b0;
      left_r   <= '0;
      age_r    <= '0;
      forced_r <= 1'b0;
      tail_r   <= '0;
    end else if (i_arm) begin
      watch_r  <= i_ready && rules_hold;
      left_r   <= arm_left;
      age_r    <= 2'd1;
      forced_r <= i_forced;
      tail_r   <= 2'(unsigned'(MAINT_LATENCY));
    end else if (watch_r) begin
      if (bus_rfm && !slot_rfm) begin
        watch_r <= 1'b0;
      end
      left_r <= left_nxt;
      if (age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
      if (!i_forced && (tail_r != '0)) begin
        tail_r <= tail_r - 1'b1;
      end
    end
  end

  // The last REF of a forced unit reaches the bus after the claim drops
  assign exempt = forced_r && (i_forced || (tail_r != '0));

  // ===========================================================================
  // Watch from the episode start to the first RFMab on the subchannel
  // ===========================================================================

  // A refresh in progress and a forced claim never hold both ranks, so only
  // this rank's tRFM extends the subchannel bound. An episode that finds the
  // other rank inside tRFM is left to the bounds of the two ranks.
  logic                  sub_watch_r;
  logic [RULE_CYC_W-1:0] sub_left_r;
  logic [RULE_CYC_W-1:0] sub_left_nxt;
  logic                  sub_rfm;

  assign sub_rfm = (bus_rfm && !slot_rfm) || (other_rfm && !other_slot_rfm);

  always_comb begin
    sub_left_nxt = (sub_left_r != '0) ? sub_left_r - 1'b1 : '0;
    if (slot_rfm) begin
      sub_left_nxt = max_cycles(sub_left_nxt, rfm_cycles);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_watch_r <= 1'b0;
      sub_left_r  <= '0;
    end else if (i_arm) begin
      sub_watch_r <= i_ready && rules_hold && !other_rfm && (other_busy_r == '0);
      sub_left_r  <= rfm_left;
    end else if (sub_watch_r) begin
      if (sub_rfm || other_slot_rfm) begin
        sub_watch_r <= 1'b0;
      end
      sub_left_r <= sub_left_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The first rule at the default timing set and the largest stop bound gives
  // the 63 cycles of the requirements
  localparam int DEFAULT_DRAIN = (int'(TIMING_RESET.t_cwl) + NCK_PER_CYCLE +
                                  int'(TIMING_RESET.t_wr) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  localparam int DEFAULT_RP = (int'(TIMING_RESET.t_rp) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  localparam int DEFAULT_SUM = DETECT_CYCLES + STOP_BOUND_MAX + LAST_COMMAND + DEFAULT_DRAIN +
                               DEFAULT_RP + ARBITRATION_LOSS;

  if (DEFAULT_SUM != ALERT_BOUND) begin : g_default_sum
    $error("ALERT bound %0d at the default timing set, expected %0d", DEFAULT_SUM, ALERT_BOUND);
  end

  a_rank_alert_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                        (watch_r && !exempt && (left_r == '0)) |-> bus_rfm);
  a_subchannel_alert_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                              (sub_watch_r && (sub_left_r == '0)) |-> sub_rfm);
`endif

endmodule
