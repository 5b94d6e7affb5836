// =============================================================================
// tb_gate_reset.sv : netlist leaves reset with known control outputs
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset;

  // ===========================================================================
  // Sizes of the small build
  // ===========================================================================
  localparam int  DATA_W      = 512;
  localparam int  DOMAINS     = 8;
  localparam int  RESET_LEN   = 8;
  localparam int  CHECK_LEN   = 64;
  localparam time HALF_PERIOD = 1429;

  // ===========================================================================
  // Stimulus, every input idle
  // ===========================================================================
  reg                clk;
  reg                rst_n;
  reg  [DATA_W-1:0]  zero_data;

  wire               axi_awready;
  wire               axi_wready;
  wire               axi_bvalid;
  wire               axi_arready;
  wire               axi_rvalid;
  wire               axi_rlast;
  wire               apb_pready;
  wire               apb_pslverr;
  wire               cmd0_valid;
  wire               cmd1_valid;
  wire               dfi_wrdata_en;
  wire               dfi_rddata_en;
  wire [DOMAINS-1:0] rd_domain_full;
  wire [DOMAINS-1:0] wr_domain_full;

  hz_ddr5_mc u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_axi_awvalid      (1'b0),
    .o_axi_awready      (axi_awready),
    .i_axi_awid         (8'd0),
    .i_axi_awaddr       (40'd0),
    .i_axi_awlen        (8'd0),
    .i_axi_awsize       (3'd6),
    .i_axi_awburst      (2'd1),
    .i_axi_awlock       (1'b0),
    .i_axi_awcache      (4'd3),
    .i_axi_awprot       (3'd0),
    .i_axi_awqos        (4'd0),
    .i_axi_awregion     (4'd0),
    .i_axi_awuser       (4'd0),
    .i_axi_wvalid       (1'b0),
    .o_axi_wready       (axi_wready),
    .i_axi_wdata        (zero_data),
    .i_axi_wstrb        (64'd0),
    .i_axi_wlast        (1'b0),
    .o_axi_bvalid       (axi_bvalid),
    .i_axi_bready       (1'b1),
    .o_axi_bid          (),
    .o_axi_bresp        (),
    .i_axi_arvalid      (1'b0),
    .o_axi_arready      (axi_arready),
    .i_axi_arid         (8'd0),
    .i_axi_araddr       (40'd0),
    .i_axi_arlen        (8'd0),
    .i_axi_arsize       (3'd6),
    .i_axi_arburst      (2'd1),
    .i_axi_arlock       (1'b0),
    .i_axi_arcache      (4'd3),
    .i_axi_arprot       (3'd0),
    .i_axi_arqos        (4'd0),
    .i_axi_arregion     (4'd0),
    .i_axi_aruser       (4'd0),
    .o_axi_rvalid       (axi_rvalid),
    .i_axi_rready       (1'b1),
    .o_axi_rid          (),
    .o_axi_rdata        (),
    .o_axi_rresp        (),
    .o_axi_rlast        (axi_rlast),
    .i_apb_psel         (1'b0),
    .i_apb_penable      (1'b0),
    .i_apb_pwrite       (1'b0),
    .i_apb_paddr        (12'd0),
    .i_apb_pwdata       (32'd0),
    .i_apb_pstrb        (4'd0),
    .i_apb_pprot        (3'd0),
    .o_apb_pready       (apb_pready),
    .o_apb_prdata       (),
    .o_apb_pslverr      (apb_pslverr),
    .o_cmd0_valid       (cmd0_valid),
    .o_cmd0_type        (),
    .o_cmd0_rank        (),
    .o_cmd0_bg          (),
    .o_cmd0_ba          (),
    .o_cmd0_row         (),
    .o_cmd0_col         (),
    .o_cmd0_phase       (),
    .o_cmd0_trace_valid (),
    .o_cmd0_trace_domain(),
    .o_cmd1_valid       (cmd1_valid),
    .o_cmd1_type        (),
    .o_cmd1_rank        (),
    .o_cmd1_bg          (),
    .o_cmd1_ba          (),
    .o_cmd1_row         (),
    .o_cmd1_col         (),
    .o_cmd1_phase       (),
    .o_cmd1_trace_valid (),
    .o_cmd1_trace_domain(),
    .o_dfi_wrdata_en    (dfi_wrdata_en),
    .o_dfi_wrdata       (),
    .o_dfi_wrdata_mask  (),
    .o_dfi_rddata_en    (dfi_rddata_en),
    .i_dfi_rddata_valid (1'b0),
    .i_dfi_rddata       (zero_data),
    .i_alert_n          (1'b1),
    .o_rd_domain_full   (rd_domain_full),
    .o_wr_domain_full   (wr_domain_full)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  // RLAST travels with the read data, so it is checked only under RVALID
  wire [13+2*DOMAINS-1:0] control = {
    axi_awready, axi_wready, axi_bvalid, axi_arready, axi_rvalid, axi_rvalid & axi_rlast,
    apb_pready, apb_pslverr, cmd0_valid, cmd1_valid, dfi_wrdata_en, dfi_rddata_en,
    1'b0, rd_domain_full, wr_domain_full
  };

  always #(HALF_PERIOD) clk = !clk;

  integer cycle;
  integer errors;

  initial begin
    clk       = 1'b0;
    rst_n     = 1'b0;
    zero_data = {DATA_W{1'b0}};
    errors    = 0;
    repeat (RESET_LEN) @(posedge clk);
    #(HALF_PERIOD) rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_LEN; cycle = cycle + 1) begin
      @(posedge clk);
      #(HALF_PERIOD / 2);
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 5) begin
          $display("control outputs unknown %0d cycles after reset: %b", cycle, control);
        end
      end
    end
    if (errors == 0) begin
      $display("PASS gate_reset");
    end else begin
      $display("FAIL gate_reset %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
