// =============================================================================
// hz_prac_abo.sv : ALERT back-off episode control
// =============================================================================

module hz_prac_abo
  import hz_pkg::*;
  import hz_refresh_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_alert,
    input logic                 i_periodic,
    input logic [   STOP_W-1:0] i_stop_bound,
    input logic [ SETTLE_W-1:0] i_settle,
    input logic [NUM_RANKS-1:0] i_rfm_busy,
    input logic [NUM_RANKS-1:0] i_rfm_demand_busy,
    input logic                 i_rfm_on_bus,

    output logic                 o_act_stop,
    output logic [NUM_RANKS-1:0] o_rfm_req,
    output logic                 o_episode_active,
    output logic                 o_episode_start,
    output logic                 o_followon,
    output logic                 o_demand,
    output logic                 o_alert_periodic
);

  typedef enum logic [2:0] {
    EP_IDLE   = 3'd0,
    EP_STOP   = 3'd1,  // stop bound running
    EP_SERVE  = 3'd2,  // RFMs owed or inside tRFM
    EP_SETTLE = 3'd3,  // ALERT_n settle after the last tRFM
    EP_HOLD   = 3'd4   // periodic mode, activations held until ALERT_n clears
  } episode_state_e;

  // ===========================================================================
  // Episode state
  // ===========================================================================
  episode_state_e                state_r;
  episode_state_e                state_nxt;
  logic           [  STOP_W-1:0] stop_count_r;
  logic           [  STOP_W-1:0] stop_count_nxt;
  logic                          stop_first_r;
  logic                          stop_first_nxt;
  logic           [SETTLE_W-1:0] settle_count_r;
  logic           [SETTLE_W-1:0] settle_count_nxt;
  logic                          act_stop_r;
  logic                          act_stop_nxt;
  logic                          drain_sent_r;
  logic                          drain_sent_nxt;
  logic                          episode_r;
  logic                          episode_nxt;
  logic                          request_r;
  logic                          request_nxt;
  logic                          start_r;
  logic                          start_nxt;
  logic                          followon_r;
  logic                          followon_nxt;
  logic                          alert_periodic_r;
  logic                          alert_periodic_nxt;

  always_comb begin
    state_nxt          = state_r;
    stop_count_nxt     = stop_count_r;
    stop_first_nxt     = 1'b0;
    settle_count_nxt   = settle_count_r;
    act_stop_nxt       = act_stop_r;
    drain_sent_nxt     = drain_sent_r;
    episode_nxt        = episode_r;
    request_nxt        = 1'b0;
    start_nxt          = 1'b0;
    followon_nxt       = 1'b0;
    alert_periodic_nxt = 1'b0;

    case (state_r)
      EP_IDLE: begin
        if (i_alert) begin
          episode_nxt    = 1'b1;
          start_nxt      = 1'b1;
          stop_count_nxt = i_stop_bound;
          stop_first_nxt = 1'b1;
          act_stop_nxt   = (i_stop_bound == '0);
          if (i_periodic) begin
            state_nxt          = EP_HOLD;
            alert_periodic_nxt = 1'b1;
            settle_count_nxt   = i_settle;
          end else begin
            state_nxt      = EP_STOP;
            request_nxt    = 1'b1;
            drain_sent_nxt = 1'b0;
          end
        end
      end

      // The second request pulse lets the sequencers block one cycle ahead
      // of the activation stop, so both reach stage 1 together
      EP_STOP: begin
        if (stop_count_r != '0) begin
          stop_count_nxt = stop_count_r - 1'b1;
        end
        if (stop_count_r == STOP_W'(1'b1)) begin
          act_stop_nxt = 1'b1;
        end
        if (!drain_sent_r && ((stop_count_r == STOP_W'(2'd2)) ||
                              (stop_first_r && (stop_count_r < STOP_W'(2'd2))))) begin
          request_nxt    = 1'b1;
          drain_sent_nxt = 1'b1;
        end
        if (act_stop_nxt && drain_sent_nxt) begin
          state_nxt = EP_SERVE;
        end
      end

      // Only the episode's own RFMs count. The scheduled RFMs of the periodic
      // grid follow each other closely enough to hold the engine here forever.
      EP_SERVE: begin
        if (i_rfm_demand_busy == '0) begin
          state_nxt        = EP_SETTLE;
          settle_count_nxt = i_settle;
        end
      end

      EP_SETTLE: begin
        if (i_rfm_demand_busy != '0) begin
          state_nxt = EP_SERVE;
        end else if (settle_count_r != '0) begin
          settle_count_nxt = settle_count_r - 1'b1;
        end else if (!i_alert) begin
          state_nxt    = EP_IDLE;
          episode_nxt  = 1'b0;
          act_stop_nxt = 1'b0;
        end else if (i_periodic) begin
          // Follow-on after a switch to periodic mode: a hold with no stop
          // bound, cleared by the scheduled RFMs
          state_nxt          = EP_HOLD;
          start_nxt          = 1'b1;
          followon_nxt       = 1'b1;
          alert_periodic_nxt = 1'b1;
          stop_count_nxt     = '0;
          settle_count_nxt   = i_settle;
        end else begin
          // Follow-on episode: no stop bound, activations stay blocked
          state_nxt      = EP_STOP;
          start_nxt      = 1'b1;
          followon_nxt   = 1'b1;
          request_nxt    = 1'b1;
          drain_sent_nxt = 1'b0;
          stop_count_nxt = '0;
          stop_first_nxt = 1'b1;
        end
      end

      EP_HOLD: begin
        if (stop_count_r != '0) begin
          stop_count_nxt = stop_count_r - 1'b1;
        end
        if (stop_count_r == STOP_W'(1'b1)) begin
          act_stop_nxt = 1'b1;
        end
        if (!i_periodic) begin
          // Demand mode has no grid to clear the hold, so the hold becomes a
          // demand episode at once and keeps what is left of its stop bound
          state_nxt      = EP_STOP;
          request_nxt    = 1'b1;
          drain_sent_nxt = 1'b0;
          stop_first_nxt = 1'b1;
        end else if (i_alert) begin
          settle_count_nxt = i_settle;
        end else if (settle_count_r != '0) begin
          settle_count_nxt = settle_count_r - 1'b1;
        end else begin
          state_nxt    = EP_IDLE;
          episode_nxt  = 1'b0;
          act_stop_nxt = 1'b0;
        end
      end

      default: begin
        state_nxt = EP_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= EP_IDLE;
      stop_count_r     <= '0;
      stop_first_r     <= 1'b0;
      settle_count_r   <= '0;
      act_stop_r       <= 1'b0;
      drain_sent_r     <= 1'b0;
      episode_r        <= 1'b0;
      request_r        <= 1'b0;
      start_r          <= 1'b0;
      followon_r       <= 1'b0;
      alert_periodic_r <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      stop_count_r     <= stop_count_nxt;
      stop_first_r     <= stop_first_nxt;
      settle_count_r   <= settle_count_nxt;
      act_stop_r       <= act_stop_nxt;
      drain_sent_r     <= drain_sent_nxt;
      episode_r        <= episode_nxt;
      request_r        <= request_nxt;
      start_r          <= start_nxt;
      followon_r       <= followon_nxt;
      alert_periodic_r <= alert_periodic_nxt;
    end
  end

  assign o_act_stop       = act_stop_r;
  assign o_rfm_req        = {NUM_RANKS{request_r}};
  assign o_episode_active = episode_r;
  assign o_episode_start  = start_r;
  assign o_followon       = followon_r;
  assign o_demand         = (state_r == EP_STOP) || (state_r == EP_SERVE) || (state_r == EP_SETTLE);
  assign o_alert_periodic = alert_periodic_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // i_rfm_busy and i_rfm_on_bus are not read here. The ALERT-to-RFM bound
  // depends on the timing registers, so hz_refresh_alert_check checks it.
  logic unused_rfm;

  assign unused_rfm = ^{i_rfm_busy, i_rfm_on_bus};

  // Requests come in pairs: arm at the start, drain max(B, 2) - 1 cycles
  // later, B being what is left of the stop bound at the arm
  logic              pair_open_r;
  logic [STOP_W-1:0] pair_left_r;
  logic              arm_request;

  assign arm_request = request_r && (state_r == EP_STOP) && !drain_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_open_r <= 1'b0;
      pair_left_r <= '0;
    end else if (arm_request) begin
      pair_open_r <= 1'b1;
      pair_left_r <= (stop_count_r < STOP_W'(2'd2)) ? STOP_W'(1'b1) : stop_count_r - 1'b1;
    end else if (pair_open_r) begin
      pair_open_r <= !request_r;
      pair_left_r <= pair_left_r - 1'b1;
    end
  end

  a_request_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    pair_open_r |-> (request_r == (pair_left_r == STOP_W'(1'b1))));
  a_stop_in_episode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_act_stop |-> o_episode_active);
  // A periodic hold never outlives periodic mode
  a_hold_to_demand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    (state_r == EP_HOLD) && !i_periodic |=> (state_r == EP_STOP));
  a_serve_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == EP_SERVE) |-> act_stop_r);
`endif

endmodule
