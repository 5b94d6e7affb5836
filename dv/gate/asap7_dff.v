// =============================================================================
// asap7_dff.v : behavioural ASAP7 flip-flop for Verilator netlist runs
// =============================================================================

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
