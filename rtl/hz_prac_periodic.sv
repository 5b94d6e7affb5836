// =============================================================================
// hz_prac_periodic.sv : periodic RFM grid, quiet windows and slots
// =============================================================================

module hz_prac_periodic
  import hz_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_enable,
    input logic             i_periodic,
    input logic [CYC_W-1:0] i_period,
    input logic [      7:0] i_quiet,

    output logic [NUM_RANKS-1:0] o_prd_quiet,
    output logic [NUM_RANKS-1:0] o_prd_slot,

    // Slot cycle of every grid period, in either mode
    output logic [NUM_RANKS-1:0] o_period_start
);

  // ===========================================================================
  // Grid, one down-counter per rank
  // ===========================================================================

  // Each counter gives the cycles left to its rank's slot. Rank 1 starts half
  // a period behind rank 0. Both run from enable whatever the mode, so a mode
  // change cannot move the grid.
  logic [    CYC_W-1:0] to_slot_r      [NUM_RANKS];
  logic [    CYC_W-1:0] start_value    [NUM_RANKS];
  logic [NUM_RANKS-1:0] armed_r;
  logic [NUM_RANKS-1:0] quiet_r;
  logic [NUM_RANKS-1:0] slot_r;
  logic [NUM_RANKS-1:0] period_start_r;

  assign start_value[0] = i_period - 1'b1;
  assign start_value[1] = (i_period >> 1) - 1'b1;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic in_window;
    logic window_first;
    logic at_slot;

    assign at_slot      = (to_slot_r[r] == '0);
    assign in_window    = !at_slot && (to_slot_r[r] <= CYC_W'(i_quiet));
    assign window_first = (i_quiet != '0) && (to_slot_r[r] == CYC_W'(i_quiet));

    // The mode is taken at the start of the window and kept to the slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_enable) begin
        to_slot_r[r] <= start_value[r];
        armed_r[r]   <= 1'b0;
        quiet_r[r]   <= 1'b0;
        slot_r[r]    <= 1'b0;
        period_start_r[r] <= 1'b0;
      end else begin
        to_slot_r[r] <= at_slot ? i_period - 1'b1 : to_slot_r[r] - 1'b1;
        if (window_first) begin
          armed_r[r] <= i_periodic;
        end else if (at_slot) begin
          armed_r[r] <= 1'b0;
        end
        quiet_r[r] <= in_window && (window_first ? i_periodic : armed_r[r]);
        slot_r[r] <= at_slot && ((i_quiet == '0) ? i_periodic : armed_r[r]);
        period_start_r[r] <= at_slot;
      end
    end
  end

  assign o_prd_quiet = quiet_r;
  assign o_prd_slot = slot_r;
  assign o_period_start = period_start_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_period_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable |-> (i_period >= CYC_W'(3'd4)));
  a_quiet_before_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         (o_prd_slot[0] && (i_quiet != '0)) |-> $past(
      o_prd_quiet[0]
  ));
  a_slot_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_prd_slot & ~o_period_start) == '0);
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_prd_slot[0] && o_prd_slot[1]));
`endif

endmodule
