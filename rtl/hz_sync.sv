// =============================================================================
// hz_sync.sv : two-flop synchronizer wrapper
// =============================================================================

module hz_sync #(
  parameter logic RESET_VALUE = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_async,
  output logic o_sync
);

  logic meta_r;
  logic sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_async;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_sync == RESET_VALUE));
  a_reset_release :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |=> (o_sync == RESET_VALUE));
  a_two_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n ##1 i_rst_n |=> (o_sync == $past(
    i_async, 2
  )));
`endif

endmodule
