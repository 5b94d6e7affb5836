// =============================================================================
// hz_fv_sched.sv : scheduler grant and starvation harness
// =============================================================================

module hz_fv_sched
  import hz_pkg::*;
#(
    parameter int WAIT_BOUND  = 0,     // S4 bound in cooperative cycles, 0 takes the service bound
    parameter bit WAIT_CHECK  = 1'b1,
    parameter bit WAIT_REACH  = 1'b0,  // the only check is for a wait one cycle short of the bound
    parameter bit HEAD_CHECK  = 1'b0,  // every head is granted within ENTRY cooperative cycles
    parameter bit HEAD_CHARGE = 1'b0,  // as HEAD_CHECK, plus 4 per grant of another starving entry
    parameter int MODE_HOLD   = 4,
    parameter int RQ_SLOTS    = 3,     // live read entries, 1 to 3
    parameter int WQ_SLOTS    = 2,     // live write entries, 1 or 2
    parameter int BANKS_FV    = 4,     // banks in use, 1, 2 or 4
    parameter int STARVE_0    = 4,     // thresholds of domains 0 and 1, cycles after enqueue
    parameter int STARVE_1    = 7,
    parameter bit ENV_RULES   = 1'b0   // urgent writes and interval starts as the units give them
) (
    input logic i_clk,
    input logic i_rst_n,

    // Enqueue, one read and one write per cycle
    input logic       i_rq_alloc,
    input logic [1:0] i_rq_alloc_slot,
    input logic       i_wq_alloc,
    input logic       i_wq_alloc_slot,
    input logic [1:0] i_new_bank,
    input logic       i_new_row,
    input logic       i_new_domain,
    input logic       i_new_same_block,

    // Entry events
    input logic [2:0] i_rq_throttle,
    input logic [2:0] i_rq_free,
    input logic [1:0] i_wq_throttle,
    input logic [1:0] i_wq_urgent,
    input logic [1:0] i_wq_free,

    // Bank readiness, blocks and reserve
    input logic [          3:0] i_ready_act,
    input logic [          3:0] i_ready_pre,
    input logic [          3:0] i_ready_rd,
    input logic [          3:0] i_ready_wr,
    input logic                 i_act_stop,
    input logic [NUM_RANKS-1:0] i_act_block,
    input logic [NUM_RANKS-1:0] i_col_block,
    input logic [          3:0] i_bank_block,
    input logic                 i_maint_reserve,
    input logic                 i_interval_start,
    input logic [          1:0] i_wr_dom_at_cap
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // The live read and write entries sit at the ends of each index range.
  // Every other entry stays empty.
  localparam int         SLOTS      = RQ_SLOTS + WQ_SLOTS;
  localparam int         STARVE_MAX = (STARVE_0 > STARVE_1) ? STARVE_0 : STARVE_1;
  localparam int         AGE_W      = $clog2(STARVE_MAX + 1);
  localparam int         WAIT_COVER = 8;
  localparam logic [1:0] BANK_MASK  = 2'(BANKS_FV - 1);

  // Service bound of the scheduler specification at the harness size. Every
  // DRAM rule is 0 cycles, because the wait counts only cycles in which every
  // bank is ready. LAG is 0 because starving is set at the threshold here.
  localparam int TURN_CYCLES    = MODE_HOLD + 6;
  localparam int ROW_PIPE       = 13;
  localparam int ACT_LOSS       = 1;
  localparam int COL_LOSS       = 3;
  localparam int ROW_CYCLES     = ROW_PIPE + ACT_LOSS + COL_LOSS;
  localparam int START_CYCLES   = 2;
  localparam int LAG_CYCLES     = 0;
  localparam int ENTRY_CYCLES   = ((TURN_CYCLES > ROW_CYCLES) ? TURN_CYCLES : ROW_CYCLES) + 1;
  localparam int SERVICE_CYCLES = LAG_CYCLES + START_CYCLES + SLOTS * ENTRY_CYCLES;
  localparam int WAIT_LIMIT     = (WAIT_BOUND > 0) ? WAIT_BOUND : SERVICE_CYCLES;
  localparam int WAIT_W         = $clog2(WAIT_LIMIT + 1);

  // Banks: two in one bank group, one in another group, one on the other rank
  localparam bank_idx_t BANK_0 = {1'b0, BG_W'(0), BA_W'(0)};
  localparam bank_idx_t BANK_1 = {1'b0, BG_W'(0), BA_W'(1)};
  localparam bank_idx_t BANK_2 = {1'b0, BG_W'(1), BA_W'(0)};
  localparam bank_idx_t BANK_3 = {1'b1, BG_W'(0), BA_W'(0)};

  function automatic bank_idx_t pick_bank(logic [1:0] index);
    case (index)
      2'd0:    return BANK_0;
      2'd1:    return BANK_1;
      2'd2:    return BANK_2;
      default: return BANK_3;
    endcase
  endfunction

  // Slot s of the harness: read slots first, then write slots
  function automatic int slot_index(int slot);
    if (slot < RQ_SLOTS) begin
      return ((slot == RQ_SLOTS - 1) && (slot > 0)) ? RQ_DEPTH - 1 : slot;
    end
    return ((slot == SLOTS - 1) && (slot > RQ_SLOTS)) ? WQ_DEPTH - 1 : slot - RQ_SLOTS;
  endfunction

  function automatic logic slot_write(int slot);
    return slot >= RQ_SLOTS;
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================
  ctrl_cfg_t ctrl;
  dom_cfg_t  dom_cfg[NUM_DOMAINS];

  always_comb begin
    ctrl                = '0;
    ctrl.enable         = 1'b1;
    ctrl.stop_bound     = 6'd16;
    ctrl.abo_settle     = 8'd8;
    ctrl.wq_high        = WQ_CNT_W'(WQ_SLOTS);
    ctrl.wq_low         = '0;
    ctrl.rd_idle        = 16'd4;
    ctrl.wr_full_margin = 6'd4;
    ctrl.prd_period     = 16'd682;
    ctrl.prd_quiet      = 8'd32;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    always_comb begin
      dom_cfg[d]        = DOM_CFG_RESET;
      dom_cfg[d].weight = (d == 0) ? 8'd2 : 8'd1;
      dom_cfg[d].starve = (d == 0) ? 16'(STARVE_0) : 16'(STARVE_1);
    end
  end

  // ===========================================================================
  // Queue model
  // ===========================================================================
  col_grant_t                col_grant;
  row_grant_t                row_grant;
  logic                      write_mode;
  issued_t                   issued0_r;
  issued_t                   issued1_r;
  issued_t                   issued0_nxt;
  issued_t                   issued1_nxt;
  logic       [   SLOTS-1:0] col_grant_slot;
  logic       [   SLOTS-1:0] row_grant_slot;
  logic                      col_grant_live;
  logic                      row_grant_live;
  int                        col_slot;
  int                        row_slot;
  logic       [   SLOTS-1:0] valid_r;
  logic       [   SLOTS-1:0] pending_r;
  logic       [         1:0] bank_sel_r     [SLOTS];
  logic       [   SLOTS-1:0] row_r;
  logic       [   SLOTS-1:0] domain_r;
  logic       [   SLOTS-1:0] link_r         [SLOTS];
  logic       [   SLOTS-1:0] order_ok;
  logic       [   AGE_W-1:0] age_r          [SLOTS];
  logic       [   SLOTS-1:0] col_done_r;
  logic       [   SLOTS-1:0] older_r        [SLOTS];
  logic       [   SLOTS-1:0] alloc;
  logic       [   SLOTS-1:0] free_slot;
  logic       [   SLOTS-1:0] throttle;
  logic       [   SLOTS-1:0] urgent;
  logic       [   SLOTS-1:0] starving;
  logic       [   SLOTS-1:0] row_hit;
  logic       [   SLOTS-1:0] row_miss;
  logic       [   SLOTS-1:0] col_on_bus;

  logic       [         1:0] new_bank;
  logic       [BANKS_FV-1:0] open_r;
  logic       [BANKS_FV-1:0] open_row_r;

  always_comb begin
    alloc = '0;
    for (int s = 0; s < RQ_SLOTS; s++) begin
      alloc[s] = i_rq_alloc && (int'(i_rq_alloc_slot) == s) && !valid_r[s];
    end
    for (int s = 0; s < WQ_SLOTS; s++) begin
      alloc[RQ_SLOTS+s] = i_wq_alloc && (int'(i_wq_alloc_slot) == s) && !valid_r[RQ_SLOTS+s];
    end
    free_slot = {i_wq_free[WQ_SLOTS-1:0], i_rq_free[RQ_SLOTS-1:0]} & valid_r & ~pending_r;
    throttle  = {i_wq_throttle[WQ_SLOTS-1:0], i_rq_throttle[RQ_SLOTS-1:0]};
    urgent    = {i_wq_urgent[WQ_SLOTS-1:0], {RQ_SLOTS{1'b0}}};
    new_bank  = i_new_bank & BANK_MASK;
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      order_ok[s] = (link_r[s] == '0);
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [1:0] sel;
      sel = bank_sel_r[s];
      row_hit[s] = open_r[sel] && (open_row_r[sel] == row_r[s]);
      row_miss[s] = open_r[sel] && (open_row_r[sel] != row_r[s]);
      starving[s] = pending_r[s] && (int'(age_r[s]) >= (domain_r[s] ? STARVE_1 : STARVE_0));
      col_on_bus[s] = issued0_r.slot.valid && issued0_r.from_queue &&
                      (issued0_r.is_write == slot_write(s)) &&
          (int'(issued0_r.entry) == slot_index(s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      pending_r  <= '0;
      row_r      <= '0;
      domain_r   <= '0;
      col_done_r <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        link_r[s]     <= '0;
        bank_sel_r[s] <= '0;
        age_r[s]      <= '0;
        older_r[s]    <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc[s]) begin
          valid_r[s]    <= 1'b1;
          pending_r[s]  <= 1'b1;
          bank_sel_r[s] <= new_bank;
          row_r[s]      <= i_new_row;
          domain_r[s]   <= i_new_domain;
          age_r[s]      <= '0;
          col_done_r[s] <= 1'b0;
        end else begin
          if (free_slot[s]) begin
            valid_r[s] <= 1'b0;
          end
          if (col_on_bus[s]) begin
            pending_r[s] <= 1'b0;
          end
          if (age_r[s] != '1) begin
            age_r[s] <= age_r[s] + 1'b1;
          end
          if (col_grant_slot[s]) begin
            col_done_r[s] <= 1'b1;
          end
        end
      end

      // Same-block links: a new entry with the same bank and row as an older
      // pending entry may share its block, and then waits for its column
      // command unless both are reads
      for (int s = 0; s < SLOTS; s++) begin
        for (int t = 0; t < SLOTS; t++) begin
          if (alloc[s]) begin
            link_r[s][t] <= i_new_same_block && (s != t) && valid_r[t] && pending_r[t] &&
                            !col_on_bus[t] && (bank_sel_r[t] == new_bank) &&
                            (row_r[t] == i_new_row) && (slot_write(s) || slot_write(t));
          end else if (col_on_bus[t] || !valid_r[t]) begin
            link_r[s][t] <= 1'b0;
          end
        end
      end

      // Age matrix: a new entry is younger than every valid entry of its queue
      for (int s = 0; s < SLOTS; s++) begin
        for (int t = 0; t < SLOTS; t++) begin
          if (slot_write(s) == slot_write(t)) begin
            if (alloc[s]) begin
              older_r[s][t] <= valid_r[t] && !free_slot[t] && (s != t);
            end else if (alloc[t] || free_slot[t]) begin
              older_r[s][t] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Entry views
  entry_t                rq_entry [RQ_DEPTH];
  entry_t                wq_entry [WQ_DEPTH];
  logic   [RQ_DEPTH-1:0] rq_older [RQ_DEPTH];
  logic   [WQ_DEPTH-1:0] wq_older [WQ_DEPTH];
  logic   [RQ_CNT_W-1:0] rq_count;
  logic   [WQ_CNT_W-1:0] wq_count;

  function automatic entry_t slot_entry(int s);
    entry_t entry;
    entry          = '0;
    entry.pending  = pending_r[s] && valid_r[s];
    entry.domain   = domain_t'(domain_r[s]);
    entry.bank     = pick_bank(bank_sel_r[s]);
    entry.row      = ROW_W'(row_r[s]);
    entry.row_hit  = valid_r[s] && row_hit[s];
    entry.row_miss = valid_r[s] && row_miss[s];
    entry.order_ok = order_ok[s];
    entry.throttle = throttle[s];
    entry.urgent   = urgent[s];
    entry.starving = starving[s] && !throttle[s];
    return entry;
  endfunction

  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_entry[i] = '0;
      rq_older[i] = '0;
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_entry[i] = '0;
      wq_older[i] = '0;
    end
    rq_count = '0;
    wq_count = '0;
    for (int s = 0; s < RQ_SLOTS; s++) begin
      rq_entry[slot_index(s)] = slot_entry(s);
      for (int t = 0; t < RQ_SLOTS; t++) begin
        rq_older[slot_index(s)][slot_index(t)] = older_r[s][t];
      end
      rq_count = rq_count + RQ_CNT_W'(valid_r[s]);
    end
    for (int s = 0; s < WQ_SLOTS; s++) begin
      wq_entry[slot_index(RQ_SLOTS + s)] = slot_entry(RQ_SLOTS + s);
      for (int t = 0; t < WQ_SLOTS; t++) begin
        wq_older[slot_index(RQ_SLOTS+s)][slot_index(RQ_SLOTS+t)] =
            older_r[RQ_SLOTS+s][RQ_SLOTS+t];
      end
      wq_count = wq_count + WQ_CNT_W'(valid_r[RQ_SLOTS+s]);
    end
  end

  // ===========================================================================
  // Bank state and readiness
  // ===========================================================================
  // Readiness is free but agrees with the open state, as the bank timing
  // unit guarantees.
  bank_ready_t                   bank_ready;
  logic        [  NUM_BANKS-1:0] bank_open;
  logic        [  NUM_BANKS-1:0] bank_block;
  logic        [NUM_DOMAINS-1:0] wr_dom_at_cap;

  always_comb begin
    bank_ready    = '0;
    bank_open     = '0;
    bank_block    = '0;
    wr_dom_at_cap = '0;
    for (int k = 0; k < BANKS_FV; k++) begin
      bank_idx_t bank;
      bank                 = pick_bank(2'(k));
      bank_open[bank]      = open_r[k];
      bank_ready.act[bank] = i_ready_act[k] && !open_r[k];
      bank_ready.pre[bank] = i_ready_pre[k] && open_r[k];
      bank_ready.rd[bank]  = i_ready_rd[k] && open_r[k];
      bank_ready.wr[bank]  = i_ready_wr[k] && open_r[k];
      bank_block[bank]     = i_bank_block[k];
    end
    wr_dom_at_cap[1:0] = i_wr_dom_at_cap;
  end

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  hz_sched #(
      .MODE_HOLD(MODE_HOLD)
  ) u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctrl          (ctrl),
      .i_dom_cfg       (dom_cfg),
      .i_timing        (TIMING_RESET),
      .i_rq_entry      (rq_entry),
      .i_wq_entry      (wq_entry),
      .i_rq_older      (rq_older),
      .i_wq_older      (wq_older),
      .i_rq_count      (rq_count),
      .i_wq_count      (wq_count),
      .i_wr_dom_at_cap (wr_dom_at_cap),
      .i_bank_ready    (bank_ready),
      .i_bank_open     (bank_open),
      .i_act_stop      (i_act_stop),
      .i_act_block     (i_act_block),
      .i_col_block     (i_col_block),
      .i_bank_block    (bank_block),
      .i_maint_reserve (i_maint_reserve),
      // The lag only masks bank readiness, which the free ready inputs cover
      .i_act_lag       ('0),
      .i_issued0       (issued0_r),
      .i_issued1       (issued1_r),
      .i_interval_start(i_interval_start),
      .o_col_grant     (col_grant),
      .o_row_grant     (row_grant),
      .o_write_mode    (write_mode)
  );

  // ===========================================================================
  // Issue stage and open rows
  // ===========================================================================

  always_comb begin
    col_grant_slot = '0;
    row_grant_slot = '0;
    col_slot       = 0;
    row_slot       = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (col_grant.valid && (col_grant.is_write == slot_write(
              s
          )) && (int'(col_grant.entry) == slot_index(
              s
          ))) begin
        col_grant_slot[s] = 1'b1;
        col_slot          = s;
      end
      if (row_grant.valid && (row_grant.is_write == slot_write(
              s
          )) && (int'(row_grant.entry) == slot_index(
              s
          ))) begin
        row_grant_slot[s] = 1'b1;
        row_slot          = s;
      end
    end
    col_grant_live = |col_grant_slot;
    row_grant_live = |row_grant_slot;
  end

  always_comb begin
    issued0_nxt = '0;
    if (col_grant.valid) begin
      issued0_nxt.slot.valid = 1'b1;
      if (col_grant.is_write) begin
        issued0_nxt.slot.cmd = col_grant.auto_pre ? CMD_WRA : CMD_WR;
      end else begin
        issued0_nxt.slot.cmd = col_grant.auto_pre ? CMD_RDA : CMD_RD;
      end
      {issued0_nxt.slot.rank, issued0_nxt.slot.bg, issued0_nxt.slot.ba} =
          pick_bank(bank_sel_r[col_slot]);
      issued0_nxt.slot.phase = COL_PHASE;
      issued0_nxt.from_queue = 1'b1;
      issued0_nxt.is_write = col_grant.is_write;
      issued0_nxt.entry = col_grant.entry;
    end

    issued1_nxt = '0;
    if (row_grant.valid) begin
      issued1_nxt.slot.valid = 1'b1;
      issued1_nxt.slot.cmd = row_grant.is_act ? CMD_ACT : CMD_PRE;
      {issued1_nxt.slot.rank, issued1_nxt.slot.bg, issued1_nxt.slot.ba} =
          pick_bank(bank_sel_r[row_slot]);
      issued1_nxt.slot.row = ROW_W'(row_r[row_slot]);
      issued1_nxt.slot.phase = ROW_PHASE;
      issued1_nxt.from_queue = 1'b1;
      issued1_nxt.is_write = row_grant.is_write;
      issued1_nxt.entry = row_grant.entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued0_r <= '0;
      issued1_r <= '0;
    end else begin
      issued0_r <= issued0_nxt;
      issued1_r <= issued1_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= '0;
      open_row_r <= '0;
    end else begin
      for (int k = 0; k < BANKS_FV; k++) begin
        bank_idx_t bank;
        bank = pick_bank(2'(k));
        if (issued0_r.slot.valid && (slot_bank(
                issued0_r.slot
            ) == bank) &&
                ((issued0_r.slot.cmd == CMD_RDA) || (issued0_r.slot.cmd == CMD_WRA))) begin
          open_r[k] <= 1'b0;
        end
        if (issued1_r.slot.valid && (slot_bank(issued1_r.slot) == bank)) begin
          open_r[k]     <= (issued1_r.slot.cmd == CMD_ACT);
          open_row_r[k] <= issued1_r.slot.row[0];
        end
      end
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  // The environment cooperates in a cycle when every bank is ready for every
  // command its state allows and nothing is throttled, blocked or reserved.
  // A starving entry that is pending and allowed by its links then waits for
  // its column command. The wait restarts whenever that lapses and at the
  // entry's column grant.
  logic              coop;
  logic [ SLOTS-1:0] served;
  logic [WAIT_W-1:0] wait_r            [SLOTS];
  logic              col_row_same_bank;

  assign coop = (i_ready_act == '1) && (i_ready_pre == '1) && (i_ready_rd == '1) &&
                (i_ready_wr == '1) && !i_act_stop && (i_act_block == '0) &&
                (i_col_block == '0) && (i_bank_block == '0) && !i_maint_reserve &&
                (throttle == '0);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      served[s] = coop && valid_r[s] && pending_r[s] && order_ok[s] && starving[s];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || !served[s] || col_grant_slot[s]) begin
        wait_r[s] <= '0;
      end else if (wait_r[s] != '1) begin
        wait_r[s] <= wait_r[s] + 1'b1;
      end
    end
  end

  // Cooperative cycles in which one head of hz_sched is held, from its first
  // cycle or the first cooperative one up to the previous cycle
  logic                head_valid;
  logic                head_same;
  logic [RQ_DEPTH-1:0] head_rq_r;
  logic [WQ_DEPTH-1:0] head_wq_r;
  logic [  WAIT_W-1:0] head_wait_r;
  logic [   SLOTS-1:0] head_slot;
  logic                head_lost;
  logic [  WAIT_W-1:0] head_charge_r;

  assign head_valid = u_sched.u_head.valid_r;
  assign head_same  = (u_sched.u_head.rq_head_r == head_rq_r) &&
                      (u_sched.u_head.wq_head_r == head_wq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_rq_r <= '0;
      head_wq_r <= '0;
    end else begin
      head_rq_r <= u_sched.u_head.rq_head_r;
      head_wq_r <= u_sched.u_head.wq_head_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !coop || !head_valid) begin
      head_wait_r <= '0;
    end else if (!head_same) begin
      head_wait_r <= WAIT_W'(1);
    end else if (head_wait_r != '1) begin
      head_wait_r <= head_wait_r + 1'b1;
    end
  end

  // Column grants of other starving entries while one head is held. Each
  // costs the head the grant cycle and the write hold of stage 1.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      head_slot[s] = slot_write(s) ? u_sched.u_head.wq_head_r[slot_index(s)] :
                                     u_sched.u_head.rq_head_r[slot_index(s)];
    end
  end

  assign head_lost = |(col_grant_slot & starving & ~head_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !coop || !head_valid) begin
      head_charge_r <= '0;
    end else if (!head_same) begin
      head_charge_r <= WAIT_W'(head_lost);
    end else if (head_lost && (head_charge_r != '1)) begin
      head_charge_r <= head_charge_r + 1'b1;
    end
  end

  assign col_row_same_bank = col_grant.valid && row_grant.valid && (pick_bank(
      bank_sel_r[col_slot]
  ) == pick_bank(
      bank_sel_r[row_slot]
  ));

  // ===========================================================================
  // Assertions
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (col_grant.valid) begin
        a_col_grant_pending_imm :
        assert (col_grant_live && ((col_grant_slot & valid_r & pending_r) != '0));
        a_col_grant_once_imm : assert ((col_grant_slot & col_done_r) == '0);
      end
      if (row_grant.valid) begin
        a_row_grant_pending_imm :
        assert (row_grant_live && ((row_grant_slot & valid_r & pending_r) != '0));
      end
      a_slots_apart_imm : assert (!col_row_same_bank);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (i_rst_n && WAIT_CHECK) begin
        a_wait_bound_imm : assert (int'(wait_r[s]) < WAIT_LIMIT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && HEAD_CHECK && coop && head_valid && head_same) begin
      a_head_bound_imm : assert (int'(head_wait_r) < ENTRY_CYCLES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && HEAD_CHARGE && coop && head_valid && head_same) begin
      a_head_charged_imm :
      assert (int'(head_wait_r) < ENTRY_CYCLES + (COL_LOSS + 1) * int'(head_charge_r));
    end
  end

  // Reachability
  logic [SLOTS-1:0] wait_near_limit;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      wait_near_limit[s] = (int'(wait_r[s]) == WAIT_LIMIT - 1);
    end
  end

  // A task with WAIT_REACH expects this assertion to fail. Its counterexample
  // is the trace of the cover, which abc bmc3 finds far sooner than smtbmc.
  if (WAIT_REACH) begin : g_reach
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        a_wait_near_limit_imm : assert (wait_near_limit == '0);
      end
    end
  end else begin : g_cover
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        c_col_write : cover (col_grant.valid && col_grant.is_write);
        c_row_act : cover (row_grant.valid && row_grant.is_act);
        c_row_pre : cover (row_grant.valid && !row_grant.is_act);
        c_starving_col : cover (|(col_grant_slot & starving));
        c_wait_long : cover (int'(wait_r[RQ_SLOTS]) >= WAIT_COVER);
      end
    end
  end

`ifdef YOSYS
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

  // Environment rules
  localparam int INTERVAL_GAP = 64;

  logic [$clog2(INTERVAL_GAP+1)-1:0] since_interval_r;
  logic [                 SLOTS-1:0] read_behind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_interval_start) begin
      since_interval_r <= '0;
    end else if (int'(since_interval_r) < INTERVAL_GAP) begin
      since_interval_r <= since_interval_r + 1'b1;
    end
  end

  always_comb begin
    read_behind = '0;
    for (int w = RQ_SLOTS; w < SLOTS; w++) begin
      for (int r = 0; r < RQ_SLOTS; r++) begin
        read_behind[w] |= valid_r[r] && pending_r[r] && (bank_sel_r[r] == bank_sel_r[w]) &&
                          (row_r[r] == row_r[w]);
      end
    end
  end

  always_comb begin
    if (ENV_RULES && i_rst_n && !init_r) begin
      // The queue marks a write urgent only while a read of its block waits for it
      assume ((urgent & ~read_behind) == '0);
      // Interval starts are tREFI apart, 1365 cycles at the reset timing set
      assume (!i_interval_start || (int'(since_interval_r) == INTERVAL_GAP));
    end
  end
`else
  for (genvar s = 0; s < SLOTS; s++) begin : g_sva
    a_col_grant_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                           col_grant_slot[s] |-> (valid_r[s] && pending_r[s]));
    a_row_grant_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                           row_grant_slot[s] |-> (valid_r[s] && pending_r[s]));
    a_col_grant_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                        col_grant_slot[s] |=> (!col_grant_slot[s] until alloc[s]));
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    (served[s] && !col_grant_slot[s]) [* WAIT_LIMIT] |-> 1'b0);
  end

  a_col_grant_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_grant.valid |-> col_grant_live);
  a_row_grant_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_grant.valid |-> row_grant_live);
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !col_row_same_bank);
`endif

endmodule
