// =============================================================================
// hz_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module hz_ram_1r1w #(
  parameter int DEPTH       = 64,
  parameter int WIDTH       = 64,
  parameter bit FALL_INPUTS = 1'b0,
  parameter int ADDR_W      = $clog2(DEPTH)
) (
  input  logic              i_clk,

  // Write port
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,

  // Read port, data one cycle after the address
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  // ===========================================================================
  // Input stage
  // ===========================================================================
  // With FALL_INPUTS the write and read inputs are held from the falling edge.
  // The array samples them at the next rising edge, so the latency is that of
  // the direct inputs, and the macros' hold time is met by half a cycle rather
  // than by delay buffers on every data pin. The sources must then settle
  // within half a cycle.
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0]  wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;

  if (FALL_INPUTS) begin : g_fall
    always_ff @(negedge i_clk) begin
      wr_en   <= i_wr_en;
      wr_addr <= i_wr_addr;
      wr_data <= i_wr_data;
      rd_en   <= i_rd_en;
      rd_addr <= i_rd_addr;
    end
  end else begin : g_direct
    assign wr_en   = i_wr_en;
    assign wr_addr = i_wr_addr;
    assign wr_data = i_wr_data;
    assign rd_en   = i_rd_en;
    assign rd_addr = i_rd_addr;
  end

`ifdef HZ_ASAP7_MACROS
  // ===========================================================================
  // ASAP7 register-file macros, tiled across the width
  // ===========================================================================
  localparam int MACRO_DEPTH  = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
  localparam int MACRO_WIDTH  = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int TILES        = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PAD_WIDTH    = TILES * MACRO_WIDTH;

  logic [PAD_WIDTH-1:0]    wr_data_pad;
  logic [PAD_WIDTH-1:0]    rd_data_pad;
  logic [MACRO_ADDR_W-1:0] wr_addr_pad;
  logic [MACRO_ADDR_W-1:0] rd_addr_pad;

  assign wr_data_pad = PAD_WIDTH'(wr_data);
  assign wr_addr_pad = MACRO_ADDR_W'(wr_addr);
  assign rd_addr_pad = MACRO_ADDR_W'(rd_addr);
  assign o_rd_data   = rd_data_pad[WIDTH-1:0];

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    if (MACRO_DEPTH == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
        .rclk      (i_clk),
        .ren_in    (rd_en),
        .raddr_in  (rd_addr_pad),
        .rdata_out (rd_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
        .wclk      (i_clk),
        .wen_in    (wr_en),
        .waddr_in  (wr_addr_pad),
        .wdata_in  (wr_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in  ({MACRO_WIDTH{1'b1}})
      );
    end else if (MACRO_DEPTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
        .rclk      (i_clk),
        .ren_in    (rd_en),
        .raddr_in  (rd_addr_pad),
        .rdata_out (rd_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
        .wclk      (i_clk),
        .wen_in    (wr_en),
        .waddr_in  (wr_addr_pad),
        .wdata_in  (wr_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in  ({MACRO_WIDTH{1'b1}})
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
        .rclk      (i_clk),
        .ren_in    (rd_en),
        .raddr_in  (rd_addr_pad),
        .rdata_out (rd_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
        .wclk      (i_clk),
        .wen_in    (wr_en),
        .waddr_in  (wr_addr_pad),
        .wdata_in  (wr_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in  ({MACRO_WIDTH{1'b1}})
      );
    end
  end
`else
  // ===========================================================================
  // Behavioural array
  // ===========================================================================
  // A read of the address written in the same cycle returns the old contents,
  // as the macros do.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge i_clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      o_rd_data <= mem[rd_addr];
    end
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_wr_addr_range : assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_rd_addr_range : assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
`endif

endmodule
