// =============================================================================
// tb_hz_axi_front_small.sv : hz_axi_front unit testbench on the small build
// =============================================================================

module tb_hz_axi_front_small;

  tb_hz_axi_front u_tb ();

endmodule
