// =============================================================================
// asap7_dff.v : behavioural ASAP7 flip-flops for Verilator netlist runs
// =============================================================================

// =============================================================================
// Rising-edge flip-flop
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

// =============================================================================
// Falling-edge flip-flops
// =============================================================================
module DFFLQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    Q <= D;
  end

endmodule
