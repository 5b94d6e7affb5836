// =============================================================================
// hz_prac_attr.sv : ALERT attribution and accounting events
// =============================================================================

module hz_prac_attr
  import hz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Issued bus
    input logic                   i_act_valid,
    input domain_t                i_act_domain,
    input bank_idx_t              i_act_bank,
    input logic      [ ROW_W-1:0] i_act_row,
    input logic                   i_rfm_valid,
    input logic      [RANK_W-1:0] i_rfm_rank,

    // Episode state
    input logic i_episode_start,
    input logic i_followon,
    input logic i_act_stop,
    input logic i_demand,

    output logic    [NUM_DOMAINS-1:0] o_evt_alert,
    output logic                      o_evt_stall_valid,
    output domain_t                   o_evt_stall_domain,
    output logic                      o_evt_rfm_valid,
    output domain_t                   o_evt_rfm_domain,
    output logic                      o_evt_prd_rfm
);

  localparam int WINDOW = 8;
  localparam int HH_COUNT_W = 8;

  // ===========================================================================
  // Heavy-hitter tables
  // ===========================================================================
  logic    [HH_COUNT_W-1:0] max_count  [NUM_RANKS];
  domain_t                  max_domain [NUM_RANKS];
  logic    [    RANK_W-1:0] max_newest;

  hz_prac_hh #(
      .HH_COUNT_W(HH_COUNT_W)
  ) u_hh (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_act_valid (i_act_valid),
      .i_act_domain(i_act_domain),
      .i_act_bank  (i_act_bank),
      .i_act_row   (i_act_row),
      .i_rfm_valid (i_rfm_valid),
      .i_rfm_rank  (i_rfm_rank),
      .o_max_count (max_count),
      .o_max_domain(max_domain),
      .o_max_newest(max_newest)
  );

  // ===========================================================================
  // Last eight activations
  // ===========================================================================
  logic    [WINDOW-1:0] window_valid_r;
  domain_t              window_domain_r[WINDOW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= '0;
      for (int i = 0; i < WINDOW; i++) begin
        window_domain_r[i] <= '0;
      end
    end else if (i_act_valid) begin
      window_valid_r     <= {window_valid_r[WINDOW-2:0], 1'b1};
      window_domain_r[0] <= i_act_domain;
      for (int i = 1; i < WINDOW; i++) begin
        window_domain_r[i] <= window_domain_r[i-1];
      end
    end
  end

  // ===========================================================================
  // Charged domain
  // ===========================================================================
  domain_t charged_r;
  domain_t pick;

  // Larger rank maximum, the rank raised last on a tie. With both maxima at
  // zero the newest activation of the window is charged.
  always_comb begin
    if ((max_count[0] == '0) && (max_count[1] == '0)) begin
      pick = window_domain_r[0];
    end else if (max_count[0] > max_count[1]) begin
      pick = max_domain[0];
    end else if (max_count[1] > max_count[0]) begin
      pick = max_domain[1];
    end else begin
      pick = max_domain[max_newest];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r <= '0;
    end else if (i_episode_start && !i_followon) begin
      charged_r <= pick;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================
  logic [NUM_DOMAINS-1:0] alert_mask;
  logic [NUM_DOMAINS-1:0] evt_alert_r;
  logic                   stall_r;
  logic                   rfm_demand_r;
  logic                   rfm_prd_r;

  always_comb begin
    alert_mask = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (window_valid_r[i]) begin
        alert_mask[window_domain_r[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_alert_r  <= '0;
      stall_r      <= 1'b0;
      rfm_demand_r <= 1'b0;
      rfm_prd_r    <= 1'b0;
    end else begin
      evt_alert_r  <= i_episode_start ? alert_mask : '0;
      stall_r      <= i_act_stop;
      rfm_demand_r <= i_rfm_valid && i_demand;
      rfm_prd_r    <= i_rfm_valid && !i_demand;
    end
  end

  assign o_evt_alert        = evt_alert_r;
  assign o_evt_stall_valid  = stall_r;
  assign o_evt_stall_domain = charged_r;
  assign o_evt_rfm_valid    = rfm_demand_r;
  assign o_evt_rfm_domain   = charged_r;
  assign o_evt_prd_rfm      = rfm_prd_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_rfm_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_evt_rfm_valid && o_evt_prd_rfm));
  a_alert_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_evt_alert != '0) |-> $past(
      i_episode_start
  ));
`endif

endmodule
