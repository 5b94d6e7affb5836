// =============================================================================
// hz_refresh_window.sv : stages of one scheduled quiet window
// =============================================================================

module hz_refresh_window
  import hz_refresh_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_quiet,
    input logic [           7:0] i_length,
    input logic [RULE_CYC_W-1:0] i_col_delay,
    input logic [RULE_CYC_W-1:0] i_prea_lead,

    output logic o_col_stop,
    output logic o_prea
);

  // ===========================================================================
  // Cycles since the window opened
  // ===========================================================================

  // The window is a run of i_length cycles that ends the cycle before its
  // slot, so the count also gives the cycles left to the slot
  logic [RULE_CYC_W-1:0] elapsed_r;
  logic [RULE_CYC_W-1:0] length;
  logic [RULE_CYC_W-1:0] remaining;

  assign length = RULE_CYC_W'(i_length);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r <= '0;
    end else if (!i_quiet) begin
      elapsed_r <= '0;
    end else if (elapsed_r != '1) begin
      elapsed_r <= elapsed_r + 1'b1;
    end
  end

  assign remaining  = (length > elapsed_r) ? length - elapsed_r : '0;

  // ===========================================================================
  // Stages
  // ===========================================================================

  // Columns stop once the last row opened before the activation stop has had
  // tRCD, and the PREA goes at a fixed lead ahead of the slot
  assign o_col_stop = i_quiet && (elapsed_r >= i_col_delay);
  assign o_prea     = i_quiet && (remaining <= i_prea_lead);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_prea_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prea |-> i_quiet);
  a_stages_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   (o_col_stop && i_quiet) |=> (o_col_stop || !i_quiet));
`endif

endmodule
