// =============================================================================
// hz_sched_dir.sv : read and write direction control
// =============================================================================

module hz_sched_dir
  import hz_pkg::*;
#(
  // A direction is held this long after each switch so that
  // no trigger can flip it faster than a turnaround
  parameter int MODE_HOLD = 16
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input ctrl_cfg_t i_ctrl,
  input dom_cfg_t  i_dom_cfg[NUM_DOMAINS],

  // Stage 1 queue summaries
  input logic                     i_rd_live,
  input logic                     i_wr_live,
  input logic      [WQ_DEPTH-1:0] i_wr_avail,
  input logic      [WQ_DEPTH-1:0] i_wq_live,
  input logic      [WQ_DEPTH-1:0] i_wq_hit,
  input logic      [WQ_DEPTH-1:0] i_wq_urgent,
  input logic      [WQ_DEPTH-1:0] i_wq_throttle,
  input bank_idx_t                i_wq_bank  [WQ_DEPTH],

  // Write column command granted
  input logic      i_col_write,
  input bank_idx_t i_col_bank,

  // Write allowance per domain
  input logic    [   WQ_DEPTH-1:0] i_wq_pending,
  input domain_t                   i_wq_domain    [WQ_DEPTH],
  input logic    [NUM_DOMAINS-1:0] i_wr_dom_at_cap,
  input logic    [NUM_DOMAINS-1:0] i_wr_dom_live,
  input logic    [NUM_DOMAINS-1:0] i_rd_dom_live,

  // Direction of the oldest starving entry
  input logic i_head_read,
  input logic i_head_write,

  output logic o_write_mode,
  output logic o_write_prep
);

  // Read time after a write turn that only a write cap or an urgent write
  // started, before either may start another
  localparam int TRIGGER_GAP = 16 * MODE_HOLD;
  // A solo turn that serves none of its set for this long is held by a refresh
  // or an RFM, so it stops adding debt and stops waiting for unwritten banks
  localparam int STALL_LIMIT = 2 * MODE_HOLD;

  localparam int HOLD_W = $clog2(MODE_HOLD);
  localparam int GAP_W = $clog2(TRIGGER_GAP);
  localparam int COUNT_W = WQ_CNT_W;
  localparam int SUM_W = WEIGHT_W + $clog2(NUM_DOMAINS);
  // The debt saturates after a solo turn of 4096 cycles at full live weight
  localparam int DEBT_W = SUM_W + 12;
  localparam int STALL_W = $clog2(STALL_LIMIT + 1);

  typedef enum logic {
    DIR_READ  = 1'b0,
    DIR_WRITE = 1'b1
  } dir_e;

  dir_e                   dir_r;
  dir_e                   dir_nxt;
  logic [     HOLD_W-1:0] hold_r;
  logic [     HOLD_W-1:0] hold_nxt;
  logic [      CYC_W-1:0] idle_r;
  logic [      CYC_W-1:0] idle_nxt;
  logic [   WQ_DEPTH-1:0] avail_r;
  logic [    COUNT_W-1:0] wr_count_r;
  logic [    COUNT_W-1:0] wr_count;
  logic                   rd_live_r;
  logic                   wr_live_r;
  logic                   wr_urgent_r;
  logic                   wr_cap_r;
  logic                   urgent_ready_r;
  logic                   cap_ready_r;
  logic                   head_read_r;
  logic                   head_write_r;

  logic [    COUNT_W-1:0] dom_pending  [NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] dom_full;
  logic [   WQ_DEPTH-1:0] wq_ready;
  logic [   WQ_DEPTH-1:0] wq_fresh;
  logic [  NUM_BANKS-1:0] turn_bank_r;
  logic [  NUM_BANKS-1:0] turn_bank_nxt;
  logic                   turn_fresh_r;

  logic                   unused_ctrl;
  logic                   idle_run;
  logic                   idle_done;
  logic                   want_write;
  logic                   solo_trigger;
  logic                   solo_r;
  logic                   solo_nxt;
  logic [      GAP_W-1:0] gap_r;
  logic [      GAP_W-1:0] gap_nxt;
  logic                   want_read;
  logic                   write_done;
  logic [   WQ_DEPTH-1:0] cap_entry;
  logic [   WQ_DEPTH-1:0] turn_set_r;
  logic [   WQ_DEPTH-1:0] turn_set_nxt;
  logic                   turn_live_r;
  logic                   turn_ready_r;
  logic                   turn_first;
  logic                   solo_done;
  logic                   turn_left;
  logic                   turn_moved_r;
  logic                   turn_stuck_r;
  logic                   turn_moved_nxt;
  logic                   turn_served;
  logic [    STALL_W-1:0] stall_r;
  logic [    STALL_W-1:0] stall_nxt;
  logic                   stall_full;
  logic [NUM_DOMAINS-1:0] turn_dom_r;
  logic [NUM_DOMAINS-1:0] turn_dom_nxt;
  logic [      SUM_W-1:0] live_weight;
  logic [      SUM_W-1:0] live_weight_r;
  logic [NUM_DOMAINS-1:0] dom_live_r;
  logic [      SUM_W-1:0] turn_weight;
  logic [      SUM_W-1:0] repay_r;
  logic [      SUM_W-1:0] repay_nxt;
  logic [     DEBT_W-1:0] debt_r;
  logic [     DEBT_W-1:0] debt_nxt;
  logic [       DEBT_W:0] debt_sum;

  // ===========================================================================
  // Summary registers and write count
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r        <= '0;
      wr_count_r     <= '0;
      rd_live_r      <= 1'b0;
      wr_live_r      <= 1'b0;
      wr_urgent_r    <= 1'b0;
      wr_cap_r       <= 1'b0;
      urgent_ready_r <= 1'b0;
      cap_ready_r    <= 1'b0;
      head_read_r    <= 1'b0;
      head_write_r   <= 1'b0;
    end else begin
      avail_r        <= i_wr_avail;
      wr_count_r     <= wr_count;
      rd_live_r      <= i_rd_live;
      wr_live_r      <= i_wr_live;
      wr_urgent_r    <= |(i_wq_live & i_wq_urgent);
      wr_cap_r       <= |(dom_full & i_wr_dom_live);
      urgent_ready_r <= |(wq_ready & i_wq_urgent);
      cap_ready_r    <= |(wq_ready & cap_entry);
      head_read_r    <= i_head_read;
      head_write_r   <= i_head_write;
    end
  end

  // ===========================================================================
  // Writes ready for data, and banks written in this turn
  // ===========================================================================
  assign wq_ready = i_wq_live & i_wq_hit;

  // Fresh writes: live, in a bank with no write granted in this turn
  always_comb begin
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_fresh[i] = i_wq_live[i] && !turn_bank_r[i_wq_bank[i]];
    end
  end

  always_comb begin
    turn_bank_nxt = turn_bank_r;
    if (dir_r == DIR_READ) begin
      turn_bank_nxt = '0;
    end else if (i_col_write) begin
      turn_bank_nxt[i_col_bank] = 1'b1;
    end
  end

  // Adder tree over the available writes
  always_comb begin
    logic [COUNT_W-1:0] level[2*WQ_DEPTH];
    level[0] = '0;
    for (int leaf = 0; leaf < WQ_DEPTH; leaf++) begin
      level[WQ_DEPTH+leaf] = COUNT_W'(avail_r[leaf]);
    end
    for (int node = WQ_DEPTH - 1; node >= 1; node--) begin
      level[node] = level[2*node] + level[2*node+1];
    end
    wr_count = level[1];
  end

  // ===========================================================================
  // Domains at their write cap
  // ===========================================================================
  // A domain counts as at its cap when its pending writes leave less room than
  // the domain-full margin, not only when every entry of its cap is queued. Its
  // next burst is then held at AW, and a domain that stops a few entries short
  // of its cap would otherwise never reach the trigger.
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_pending[d] = '0;
      for (int i = 0; i < WQ_DEPTH; i++) begin
        dom_pending[d] = dom_pending[d] +
                         COUNT_W'(i_wq_pending[i] && (i_wq_domain[i] == domain_t'(d)));
      end
      dom_full[d] = i_wr_dom_at_cap[d] ||
                    ((COUNT_W + 1)'(dom_pending[d]) + (COUNT_W + 1)'(i_ctrl.wr_full_margin) >
                     (COUNT_W + 1)'(i_dom_cfg[d].wr_cap));
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      cap_entry[i] = i_wq_pending[i] && dom_full[i_wq_domain[i]];
    end
  end

  // ===========================================================================
  // Read idle time
  // ===========================================================================
  assign idle_run  = !rd_live_r && wr_live_r;
  assign idle_done = idle_run && (idle_r >= i_ctrl.rd_idle);

  always_comb begin
    idle_nxt = '0;
    if (idle_run && (dir_r == DIR_READ) && (idle_r != '1)) begin
      idle_nxt = idle_r + 1'b1;
    end else if (idle_run && (dir_r == DIR_READ)) begin
      idle_nxt = idle_r;
    end
  end

  // ===========================================================================
  // Direction
  // ===========================================================================
  // The oldest starving entry sets the direction over every other trigger.
  // A domain at its cap or an urgent write starts a solo turn, which costs the
  // other domains two turnarounds, so solo turns are spaced by TRIGGER_GAP
  // cycles, and cap turns also by their debt. Write prep opens the rows of
  // their writes in read mode, so that a solo turn starts on a hit.
  assign solo_trigger = (urgent_ready_r || (cap_ready_r && (debt_r == '0))) && (gap_r == '0);
  assign o_write_prep = i_ctrl.enable && (dir_r == DIR_READ) && (gap_r == '0) &&
                        (wr_urgent_r || (wr_cap_r && (debt_r == '0)));
  assign want_write = head_write_r ||
                      (!head_read_r && ((wr_count_r >= i_ctrl.wq_high) || solo_trigger ||
                                        idle_done));
  // Write mode ends inside its hold time once no write is left to serve, because
  // the rest of the hold would leave the data bus idle. The turnaround that the
  // hold protects has then already been paid.
  // A solo turn ends there too once its end rule holds.
  assign write_done = (dir_r == DIR_WRITE) && rd_live_r && !head_write_r &&
                      (!wr_live_r || (solo_r && solo_done));

  // The ready summaries of the turn lag its set by one cycle
  assign turn_first = (int'(hold_r) == MODE_HOLD - 1);
  assign solo_done = !turn_first && !turn_ready_r && !(turn_fresh_r && !stall_full) &&
                     !urgent_ready_r && (!(turn_live_r || wr_urgent_r) || rd_live_r);
  assign want_read = head_read_r ||
                     (!head_write_r &&
                      ((solo_r ? solo_done :
                        ((wr_count_r <= i_ctrl.wq_low) &&
                         ((!wr_urgent_r && !wr_cap_r) ||
                          (rd_live_r && !urgent_ready_r && !cap_ready_r)))) ||
                       (!wr_live_r && rd_live_r)));

  always_comb begin
    dir_nxt  = dir_r;
    hold_nxt = (hold_r != '0) ? hold_r - 1'b1 : hold_r;
    solo_nxt = solo_r;
    gap_nxt  = (gap_r != '0) ? gap_r - 1'b1 : gap_r;
    if (!i_ctrl.enable) begin
      dir_nxt  = DIR_READ;
      hold_nxt = '0;
      solo_nxt = 1'b0;
    end else if (hold_r == '0) begin
      if ((dir_r == DIR_READ) && want_write) begin
        dir_nxt  = DIR_WRITE;
        hold_nxt = HOLD_W'(MODE_HOLD - 1);
        solo_nxt = !head_write_r && (wr_count_r < i_ctrl.wq_high) && !idle_done;
      end else if ((dir_r == DIR_WRITE) && want_read) begin
        dir_nxt  = DIR_READ;
        hold_nxt = HOLD_W'(MODE_HOLD - 1);
      end
    end else if (write_done) begin
      dir_nxt  = DIR_READ;
      hold_nxt = HOLD_W'(MODE_HOLD - 1);
    end
    // Reaching the high watermark turns it into a watermark turn
    if ((dir_r == DIR_WRITE) && (dir_nxt == DIR_WRITE) && (wr_count_r >= i_ctrl.wq_high)) begin
      solo_nxt = 1'b0;
    end
    if (i_ctrl.enable && (dir_r == DIR_WRITE) && (dir_nxt == DIR_READ) && solo_r &&
        !(turn_left && (!(turn_moved_r || turn_served) || turn_stuck_r || head_read_r))) begin
      gap_nxt = GAP_W'(TRIGGER_GAP - 1);
    end
  end

  // A solo turn starts the gap unless writes of its set remain and it served
  // none of them, one of them is stuck other than by its throttle, or a read
  // is the head. Those writes start the next turn once the debt is paid.
  assign turn_left = |turn_set_r;

  always_comb begin
    turn_moved_nxt = turn_moved_r;
    if (dir_r == DIR_READ) begin
      turn_moved_nxt = 1'b0;
    end else if (solo_r && turn_served) begin
      turn_moved_nxt = 1'b1;
    end
  end

  // Writes queued by the domains at their cap when a solo turn starts
  always_comb begin
    turn_set_nxt = turn_set_r & i_wq_pending;
    turn_dom_nxt = turn_dom_r;
    if ((dir_nxt == DIR_READ) || !solo_nxt) begin
      turn_set_nxt = '0;
      turn_dom_nxt = '0;
    end else if (dir_r == DIR_READ) begin
      turn_set_nxt = cap_entry;
      turn_dom_nxt = dom_full & i_wr_dom_live;
    end
  end

  // ===========================================================================
  // Solo turn debt
  // ===========================================================================
  // Every cycle of a solo turn adds the weight of the domains with live work,
  // and every cycle outside one pays back the weight of the last turn's
  // domains. The cap trigger waits for the debt as well as for the gap, so a
  // domain of weight w waits W / w cycles for every cycle of its solo turns,
  // where W is the live weight. Urgent writes wait only for the gap. The live
  // set is registered ahead of the weight sum, because it comes out of the
  // eligibility logic late in the cycle.
  always_comb begin
    live_weight = '0;
    turn_weight = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (dom_live_r[d]) begin
        live_weight = live_weight + SUM_W'(i_dom_cfg[d].weight);
      end
      if (turn_dom_r[d]) begin
        turn_weight = turn_weight + SUM_W'(i_dom_cfg[d].weight);
      end
    end
  end

  // Cycles since the turn last served a write of its set
  assign turn_served = |(turn_set_r & ~i_wq_pending);
  assign stall_full  = (int'(stall_r) == STALL_LIMIT);

  always_comb begin
    stall_nxt = '0;
    if ((dir_r == DIR_WRITE) && solo_r && !turn_served && !stall_full) begin
      stall_nxt = stall_r + 1'b1;
    end else if ((dir_r == DIR_WRITE) && solo_r && !turn_served) begin
      stall_nxt = stall_r;
    end
  end

  always_comb begin
    debt_sum  = (DEBT_W + 1)'(debt_r) + (DEBT_W + 1)'(live_weight_r);
    debt_nxt  = debt_r;
    repay_nxt = repay_r;
    if (!i_ctrl.enable) begin
      debt_nxt = '0;
    end else if ((dir_r == DIR_WRITE) && solo_r) begin
      if ((turn_weight != '0) && !stall_full) begin
        debt_nxt = debt_sum[DEBT_W] ? '1 : debt_sum[DEBT_W-1:0];
      end
      if (turn_weight != '0) begin
        repay_nxt = turn_weight;
      end
    end else if (debt_r > DEBT_W'(repay_r)) begin
      debt_nxt = debt_r - DEBT_W'(repay_r);
    end else begin
      debt_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dir_r         <= DIR_READ;
      hold_r        <= '0;
      idle_r        <= '0;
      solo_r        <= 1'b0;
      gap_r         <= '0;
      turn_set_r    <= '0;
      turn_live_r   <= 1'b0;
      turn_ready_r  <= 1'b0;
      turn_fresh_r  <= 1'b0;
      turn_bank_r   <= '0;
      turn_moved_r  <= 1'b0;
      turn_stuck_r  <= 1'b0;
      turn_dom_r    <= '0;
      stall_r       <= '0;
      live_weight_r <= '0;
      dom_live_r    <= '0;
      repay_r       <= '0;
      debt_r        <= '0;
    end else begin
      dir_r         <= dir_nxt;
      hold_r        <= hold_nxt;
      idle_r        <= idle_nxt;
      solo_r        <= solo_nxt;
      gap_r         <= gap_nxt;
      turn_set_r    <= turn_set_nxt;
      turn_live_r   <= |(turn_set_r & i_wq_live);
      turn_ready_r  <= |(turn_set_r & wq_ready);
      turn_fresh_r  <= |(turn_set_r & wq_fresh);
      turn_bank_r   <= turn_bank_nxt;
      turn_moved_r  <= turn_moved_nxt;
      turn_stuck_r  <= |(turn_set_r & i_wq_pending & ~i_wq_live & ~i_wq_throttle);
      turn_dom_r    <= turn_dom_nxt;
      stall_r       <= stall_nxt;
      live_weight_r <= live_weight;
      dom_live_r    <= i_rd_dom_live | i_wr_dom_live;
      repay_r       <= repay_nxt;
      debt_r        <= debt_nxt;
    end
  end

  assign o_write_mode = (dir_r == DIR_WRITE);

  assign unused_ctrl = ^{i_ctrl.ref_enable, i_ctrl.ref_same_bank, i_ctrl.periodic,
                         i_ctrl.ref_postpone, i_ctrl.ref_pullin, i_ctrl.stop_bound,
                         i_ctrl.rfm_count, i_ctrl.abo_settle, i_ctrl.prd_period,
                         i_ctrl.prd_quiet, i_ctrl.prd_act_cap, i_ctrl.prd_rot_len};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                 (dir_nxt != dir_r) && i_ctrl.enable |->
                                 (hold_r == '0) || write_done);
  a_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ctrl.enable |=> (dir_r == DIR_READ));
  a_head_one_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_read_r && head_write_r));
  a_gap_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (gap_r != '0) && (dir_r == DIR_WRITE) |-> !solo_r);
  a_turn_set_solo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (turn_set_r != '0) |-> (dir_r == DIR_WRITE) && solo_r);
  a_debt_repaid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (debt_r != '0) && !((dir_r == DIR_WRITE) && solo_r) |-> (repay_r != '0));
  a_stall_solo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !((dir_r == DIR_WRITE) && solo_r) |=> (stall_r == '0));
  a_stall_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(stall_r) <= STALL_LIMIT);
  a_solo_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (dir_r == DIR_READ) && (dir_nxt == DIR_WRITE) && solo_nxt |->
                   urgent_ready_r || cap_ready_r);
  a_prep_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write_prep |-> (dir_r == DIR_READ));
  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wr_count_r) <= WQ_DEPTH);
`endif

endmodule
