// =============================================================================
// hz_prac.sv : ALERT back-off, attribution and activation budgets
// =============================================================================

module hz_prac
  import hz_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input ctrl_cfg_t                 i_ctrl,
    input dom_cfg_t                  i_dom_cfg       [NUM_DOMAINS],
    input logic                      i_alert_n,
    input issued_t                   i_issued0,
    input issued_t                   i_issued1,
    input logic                      i_interval_start,
    input logic      [NUM_RANKS-1:0] i_rfm_busy,
    input logic      [NUM_RANKS-1:0] i_rfm_demand_busy,

    // Episode control
    output logic                 o_act_stop,
    output logic [NUM_RANKS-1:0] o_rfm_req,
    output logic [NUM_RANKS-1:0] o_prd_quiet,
    output logic [NUM_RANKS-1:0] o_prd_slot,
    output logic                 o_episode_active,

    // Budgets
    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at_budget,
    output logic                                  o_throttle_set_valid,
    output domain_t                               o_throttle_set_domain,
    output bank_idx_t                             o_throttle_set_bank,
    output logic      [          NUM_DOMAINS-1:0] o_dom_at_budget,
    output logic      [            NUM_BANKS-1:0] o_act_lag,

    // Periodic quotas
    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at_quota,
    output logic                                  o_quota_set_valid,
    output domain_t                               o_quota_set_domain,
    output bank_idx_t                             o_quota_set_bank,
    output logic      [            NUM_RANKS-1:0] o_quota_clear,
    output logic      [NUM_RANKS*NUM_DOMAINS-1:0] o_off_phase,

    // Accounting events
    output logic    [NUM_DOMAINS-1:0] o_evt_alert,
    output logic                      o_evt_stall_valid,
    output domain_t                   o_evt_stall_domain,
    output logic                      o_evt_rfm_valid,
    output domain_t                   o_evt_rfm_domain,
    output logic                      o_evt_episode,
    output logic                      o_evt_prd_rfm,
    output logic                      o_evt_alert_periodic,
    output logic                      o_evt_quota_over
);

  // ===========================================================================
  // ALERT_n synchronizer
  // ===========================================================================
  logic alert_n_sync;
  logic alert;

  hz_sync #(
      .RESET_VALUE(1'b1)
  ) u_alert_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_alert_n),
      .o_sync (alert_n_sync)
  );

  assign alert = !alert_n_sync;

  // ===========================================================================
  // Issued bus decode
  // ===========================================================================
  logic                  act_valid;
  domain_t               act_domain;
  bank_idx_t             act_bank;
  logic      [ROW_W-1:0] act_row;
  logic                  rfm_valid;

  assign act_valid  = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_ACT) &&
                      i_issued1.slot.trace.valid;
  assign act_domain = i_issued1.slot.trace.domain;
  assign act_bank = slot_bank(i_issued1.slot);
  assign act_row = i_issued1.slot.row;
  assign rfm_valid = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_RFMAB);

  // ===========================================================================
  // Episodes
  // ===========================================================================
  logic episode_start;
  logic followon;
  logic demand;

  hz_prac_abo u_abo (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alert          (alert),
      .i_periodic       (i_ctrl.periodic),
      .i_stop_bound     (i_ctrl.stop_bound),
      .i_settle         (i_ctrl.abo_settle),
      .i_rfm_busy       (i_rfm_busy),
      .i_rfm_demand_busy(i_rfm_demand_busy),
      .i_rfm_on_bus     (rfm_valid),
      .o_act_stop       (o_act_stop),
      .o_rfm_req        (o_rfm_req),
      .o_episode_active (o_episode_active),
      .o_episode_start  (episode_start),
      .o_followon       (followon),
      .o_demand         (demand),
      .o_alert_periodic (o_evt_alert_periodic)
  );

  assign o_evt_episode = episode_start;

  // ===========================================================================
  // Attribution
  // ===========================================================================
  hz_prac_attr u_attr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_act_valid       (act_valid),
      .i_act_domain      (act_domain),
      .i_act_bank        (act_bank),
      .i_act_row         (act_row),
      .i_rfm_valid       (rfm_valid),
      .i_rfm_rank        (i_issued1.slot.rank),
      .i_episode_start   (episode_start),
      .i_followon        (followon),
      .i_act_stop        (o_act_stop),
      .i_demand          (demand),
      .o_evt_alert       (o_evt_alert),
      .o_evt_stall_valid (o_evt_stall_valid),
      .o_evt_stall_domain(o_evt_stall_domain),
      .o_evt_rfm_valid   (o_evt_rfm_valid),
      .o_evt_rfm_domain  (o_evt_rfm_domain),
      .o_evt_prd_rfm     (o_evt_prd_rfm)
  );

  // ===========================================================================
  // Activation budgets
  // ===========================================================================
  logic [BUDGET_W-1:0] budget[NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_budget
    assign budget[d] = i_dom_cfg[d].budget;
  end

  hz_prac_budget u_budget (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_budget             (budget),
      .i_interval_start     (i_interval_start),
      .i_act_valid          (act_valid),
      .i_act_domain         (act_domain),
      .i_act_bank           (act_bank),
      .o_at_budget          (o_at_budget),
      .o_throttle_set_valid (o_throttle_set_valid),
      .o_throttle_set_domain(o_throttle_set_domain),
      .o_throttle_set_bank  (o_throttle_set_bank),
      .o_dom_at_budget      (o_dom_at_budget),
      .o_act_lag            (o_act_lag)
  );

  // ===========================================================================
  // Periodic quotas
  // ===========================================================================
  logic [    QUOTA_W-1:0] quota        [NUM_DOMAINS];
  logic [PRD_PHASE_W-1:0] phase        [NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] dom_enable;
  logic [  NUM_RANKS-1:0] period_start;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_quota
    assign quota[d]      = i_dom_cfg[d].prd_quota;
    assign phase[d]      = i_dom_cfg[d].prd_phase;
    assign dom_enable[d] = i_dom_cfg[d].enable;
  end

  hz_prac_quota u_quota (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (i_ctrl.enable),
      .i_periodic        (i_ctrl.periodic),
      .i_rot_len         (i_ctrl.prd_rot_len),
      .i_quota           (quota),
      .i_phase           (phase),
      .i_period_start    (period_start),
      .i_act_valid       (act_valid),
      .i_act_domain      (act_domain),
      .i_act_bank        (act_bank),
      .o_at_quota        (o_at_quota),
      .o_quota_set_valid (o_quota_set_valid),
      .o_quota_set_domain(o_quota_set_domain),
      .o_quota_set_bank  (o_quota_set_bank),
      .o_quota_clear     (o_quota_clear),
      .o_off_phase       (o_off_phase)
  );

  hz_prac_quota_check u_quota_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dom_enable(dom_enable),
      .i_quota     (quota),
      .i_phase     (phase),
      .i_rot_len   (i_ctrl.prd_rot_len),
      .i_act_cap   (i_ctrl.prd_act_cap),
      .o_over      (o_evt_quota_over)
  );

  // ===========================================================================
  // Periodic RFM grid
  // ===========================================================================
  hz_prac_periodic u_periodic (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_ctrl.enable),
      .i_periodic    (i_ctrl.periodic),
      .i_period      (i_ctrl.prd_period),
      .i_quiet       (i_ctrl.prd_quiet),
      .o_prd_quiet   (o_prd_quiet),
      .o_prd_slot    (o_prd_slot),
      .o_period_start(period_start)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Activations are counted from slot 1 only
  a_act_in_row_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issued0.slot.valid |-> is_col_cmd(
      i_issued0.slot.cmd
  ));
  a_act_traced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                  (i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_ACT))
                                  |-> i_issued1.slot.trace.valid);
`endif

endmodule
