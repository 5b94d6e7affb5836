// =============================================================================
// tb_hz_csr_small.sv : hz_csr unit testbench on the small build
// =============================================================================

module tb_hz_csr_small;

  tb_hz_csr u_tb ();

endmodule
