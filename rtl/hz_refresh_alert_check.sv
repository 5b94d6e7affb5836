// =============================================================================
// hz_refresh_alert_check.sv : ALERT-to-RFM bound of one rank
// =============================================================================

module hz_refresh_alert_check
  import hz_pkg::*;
  import hz_refresh_pkg::*;
#(
    parameter int RANK = 0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_arm,
    input logic                     i_ready,
    input logic                     i_forced,
    input logic                     i_same_bank,
    input logic    [    STOP_W-1:0] i_stop_bound,
    input logic    [RULE_CYC_W-1:0] i_rfc1_cycles,
    input logic    [RULE_CYC_W-1:0] i_rfcsb_cycles,
    input logic    [RULE_CYC_W-1:0] i_rfm_cycles,
    input logic    [RULE_CYC_W-1:0] i_rp_cycles,
    input issued_t                  i_issued1
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // The first request pulse of an episode is three cycles after ALERT_n fell
  localparam int ARM_DELAY = 3;
  localparam int ARM_LEFT = ALERT_BOUND - ARM_DELAY - 1;

  // ===========================================================================
  // Bus decode
  // ===========================================================================
  logic                  rank_cmd;
  logic                  bus_rfm;
  logic                  bus_ref;
  logic                  bus_refab;
  logic [RULE_CYC_W-1:0] ref_cycles;

  assign rank_cmd = i_issued1.slot.valid && !i_issued1.from_queue &&
                    (i_issued1.slot.rank == RANK_W'(unsigned'(RANK)));
  assign bus_rfm = rank_cmd && (i_issued1.slot.cmd == CMD_RFMAB);
  assign bus_refab = rank_cmd && (i_issued1.slot.cmd == CMD_REFAB);
  assign bus_ref = bus_refab || (rank_cmd && (i_issued1.slot.cmd == CMD_REFSB));
  assign ref_cycles = bus_refab ? i_rfc1_cycles : i_rfcsb_cycles;

  // ===========================================================================
  // Refresh in progress
  // ===========================================================================

  // Cycles until an RFMab at ROW_PHASE is legal after the rank's last REF
  logic [RULE_CYC_W-1:0] ref_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_busy_r <= '0;
    end else if (bus_ref) begin
      ref_busy_r <= (ref_cycles != '0) ? ref_cycles - 1'b1 : '0;
    end else if (ref_busy_r != '0) begin
      ref_busy_r <= ref_busy_r - 1'b1;
    end
  end

  // Cycles until the next RFMab is legal after the rank's last RFMab
  logic [RULE_CYC_W-1:0] rfm_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfm_busy_r <= '0;
    end else if (bus_rfm) begin
      rfm_busy_r <= (i_rfm_cycles != '0) ? i_rfm_cycles - 1'b1 : '0;
    end else if (rfm_busy_r != '0) begin
      rfm_busy_r <= rfm_busy_r - 1'b1;
    end
  end

  // ===========================================================================
  // Watch from the episode start to the first RFMab
  // ===========================================================================
  logic                  watch_r;
  logic [RULE_CYC_W-1:0] left_r;
  logic [RULE_CYC_W-1:0] left_nxt;
  logic [           1:0] age_r;
  logic                  forced_r;
  logic [           1:0] tail_r;
  logic                  exempt;
  logic [RULE_CYC_W-1:0] arm_left;
  logic                  slot_rfm;

  function automatic logic [RULE_CYC_W-1:0] max_cycles(logic [RULE_CYC_W-1:0] a,
                                                       logic [RULE_CYC_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // A rank inside tRFC1 at the start is served when its refresh ends. A rank
  // that holds a forced claim is served tRP after its unit ends, because a
  // REFsb unit leaves the other bank sets open. A scheduled RFMab still in
  // its tRFM at the start delays the rank's demand RFM until the tRFM ends.
  // An RFMab on the bus before the start plus MAINT_LATENCY was decided before
  // the arm, so it is the slot command of a quiet window and not the episode's
  // own. It does not end the watch and is treated as still in its tRFM.
  logic [RULE_CYC_W-1:0] forced_extra;

  assign forced_extra = i_rp_cycles + 1'b1;
  assign slot_rfm = bus_rfm && (int'(age_r) < MAINT_LATENCY);

  always_comb begin
    arm_left = RULE_CYC_W'(unsigned'(ARM_LEFT));
    if (i_forced) begin
      arm_left = max_cycles(arm_left, (bus_ref ? ref_cycles : ref_busy_r) + forced_extra);
    end else if (bus_refab) begin
      arm_left = max_cycles(arm_left, ref_cycles);
    end else if (!i_same_bank) begin
      arm_left = max_cycles(arm_left, ref_busy_r);
    end
    arm_left = max_cycles(arm_left, bus_rfm ? i_rfm_cycles : rfm_busy_r);

    left_nxt = (left_r != '0) ? left_r - 1'b1 : '0;
    if (bus_ref && forced_r) begin
      left_nxt = max_cycles(left_nxt, ref_cycles + forced_extra);
    end else if (bus_refab && (int'(age_r) < MAINT_LATENCY)) begin
      left_nxt = max_cycles(left_nxt, ref_cycles);
    end
    if (slot_rfm) begin
      left_nxt = max_cycles(left_nxt, i_rfm_cycles);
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
      watch_r  <= i_ready && (int'(i_stop_bound) <= STOP_BOUND_MAX);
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
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_rank_alert_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                        (watch_r && !exempt && (left_r == '0)) |-> bus_rfm);
`endif

endmodule
