// =============================================================================
// hz_prac_quota_check.sv : quota sum per phase against the cap
// =============================================================================

module hz_prac_quota_check
  import hz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_DOMAINS-1:0] i_dom_enable,
    input logic [    QUOTA_W-1:0] i_quota     [NUM_DOMAINS],
    input logic [PRD_PHASE_W-1:0] i_phase     [NUM_DOMAINS],
    input logic [  PRD_ROT_W-1:0] i_rot_len,
    input logic [            7:0] i_act_cap,

    // Every cycle in which the setting of two cycles before is over the cap
    output logic o_over
);

  localparam int NUM_PHASES = 1 << PRD_PHASE_W;
  localparam int GROUP = 4;
  localparam int NUM_GROUPS = NUM_DOMAINS / GROUP;
  localparam int PART_W = QUOTA_W + $clog2(GROUP);
  localparam int SUM_W = QUOTA_W + $clog2(NUM_DOMAINS);

  // ===========================================================================
  // Stage 1: partial sums of four domains per phase
  // ===========================================================================
  logic                 part_valid_r;
  logic [   PART_W-1:0] part_r       [NUM_PHASES][NUM_GROUPS];
  logic [   PART_W-1:0] part_nxt     [NUM_PHASES][NUM_GROUPS];
  logic [PRD_ROT_W-1:0] rot_len_r;
  logic [          7:0] act_cap_r;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        part_nxt[p][g] = '0;
        for (int i = 0; i < GROUP; i++) begin
          if (i_dom_enable[g*GROUP+i] && (int'(i_phase[g*GROUP+i]) == p)) begin
            part_nxt[p][g] = part_nxt[p][g] + PART_W'(i_quota[g*GROUP+i]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    part_r    <= part_nxt;
    rot_len_r <= i_rot_len;
    act_cap_r <= i_act_cap;
  end

  // ===========================================================================
  // Stage 2: phase totals and compare
  // ===========================================================================
  logic [NUM_PHASES-1:0] phase_over;
  logic                  over_r;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic [SUM_W-1:0] total;
      total = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        total = total + SUM_W'(part_r[p][g]);
      end
      phase_over[p] = (PRD_ROT_W'(unsigned'(p)) < rot_len_r) && (total > SUM_W'(act_cap_r)) &&
                      (act_cap_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      over_r <= 1'b0;
    end else begin
      over_r <= part_valid_r && (phase_over != '0);
    end
  end

  assign o_over = over_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_over_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_over));
`endif

endmodule
