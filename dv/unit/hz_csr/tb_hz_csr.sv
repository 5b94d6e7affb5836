// =============================================================================
// tb_hz_csr.sv : unit testbench of the register file
// =============================================================================

module tb_hz_csr;

  import hz_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int CLK_HALF = 1428;
  localparam int NUM_KINDS = 5;
  localparam int NUM_GLOBAL = 3;
  localparam int NUM_DOM_REGS = 5;
  localparam int NUM_FLAGS = 4;

  // The map holds register and counter blocks for 16 domains. A build with
  // fewer domains answers the upper blocks as the lower ones.
  localparam int MAP_DOMAINS = 16;

  // ===========================================================================
  // Register map as software sees it
  // ===========================================================================
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_APPLY = 12'h004;
  localparam logic [11:0] A_MODE = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_SCHED = 12'h010;
  localparam logic [11:0] A_RDIDLE = 12'h014;
  localparam logic [11:0] A_ABO = 12'h018;
  localparam logic [11:0] A_REF = 12'h01C;
  localparam logic [11:0] A_PRD_PERIOD = 12'h020;
  localparam logic [11:0] A_PRD_CFG = 12'h024;
  localparam logic [11:0] A_PRD_ROT = 12'h028;
  localparam logic [11:0] A_ID = 12'h03C;
  localparam logic [11:0] A_TIMING = 12'h040;
  localparam logic [11:0] A_DOM = 12'h200;
  localparam logic [11:0] A_CNT = 12'h400;
  localparam logic [11:0] A_GCNT = 12'h800;

  // Timing reset values in register order (DDR5-5600 table)
  int timing_default[29] = '{
      45,
      45,
      90,
      135,
      46,
      44,
      8,
      14,
      38,
      8,
      14,
      56,
      84,
      21,
      14,
      7,
      28,
      2,
      10,
      10,
      12,
      8,
      826,
      364,
      22,
      980,
      1365,
      5,
      5
  };

  typedef enum int {
    K_NONE,
    K_PLAIN,
    K_APPLY,
    K_STATUS,
    K_ID,
    K_CNT_LO,
    K_CNT_HI
  } kind_e;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                          clk;
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic        [ APB_ADDR_W-1:0] paddr;
  logic        [ APB_DATA_W-1:0] pwdata;
  logic        [            3:0] pstrb;
  logic        [            2:0] pprot;
  logic                          pready;
  logic        [ APB_DATA_W-1:0] prdata;
  logic                          pslverr;
  timing_cfg_t                   timing;
  ctrl_cfg_t                     ctrl;
  dom_cfg_t                      dom_cfg            [NUM_DOMAINS];
  logic                          interval_start;
  logic                          episode_active;
  logic                          write_mode;
  issued_t                       issued0;
  issued_t                       issued1;
  logic        [NUM_DOMAINS-1:0] evt_alert;
  logic                          evt_stall_valid;
  domain_t                       evt_stall_domain;
  logic                          evt_rfm_valid;
  domain_t                       evt_rfm_domain;
  logic                          evt_episode;
  logic                          evt_prd_rfm;
  logic                          evt_alert_periodic;
  logic                          prd_late;
  logic                          quota_over;
  logic                          rd_unexpected;

  hz_csr u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_apb_psel          (psel),
      .i_apb_penable       (penable),
      .i_apb_pwrite        (pwrite),
      .i_apb_paddr         (paddr),
      .i_apb_pwdata        (pwdata),
      .i_apb_pstrb         (pstrb),
      .i_apb_pprot         (pprot),
      .o_apb_pready        (pready),
      .o_apb_prdata        (prdata),
      .o_apb_pslverr       (pslverr),
      .o_timing            (timing),
      .o_ctrl              (ctrl),
      .o_dom_cfg           (dom_cfg),
      .i_interval_start    (interval_start),
      .i_episode_active    (episode_active),
      .i_write_mode        (write_mode),
      .i_issued0           (issued0),
      .i_issued1           (issued1),
      .i_evt_alert         (evt_alert),
      .i_evt_stall_valid   (evt_stall_valid),
      .i_evt_stall_domain  (evt_stall_domain),
      .i_evt_rfm_valid     (evt_rfm_valid),
      .i_evt_rfm_domain    (evt_rfm_domain),
      .i_evt_episode       (evt_episode),
      .i_evt_prd_rfm       (evt_prd_rfm),
      .i_evt_alert_periodic(evt_alert_periodic),
      .i_prd_late          (prd_late),
      .i_quota_over        (quota_over),
      .i_rd_unexpected     (rd_unexpected)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  `include "tb_unit_report.svh"

  // ===========================================================================
  // Register model
  // ===========================================================================
  logic            [31:0] reg_mask      [int];
  logic            [31:0] reg_reset     [int];
  logic            [31:0] reg_val       [int];
  bit                     reg_cfg       [int];
  logic            [31:0] mode_live;
  logic            [31:0] rot_live;
  logic            [31:0] dom_live      [NUM_DOMAINS] [NUM_DOM_REGS];
  bit                     apply_pending;
  logic            [ 3:0] flags;
  longint unsigned        dom_count     [NUM_DOMAINS] [   NUM_KINDS];
  longint unsigned        glob_count    [ NUM_GLOBAL];
  bit                     snap_valid;
  int                     snap_id;
  logic            [31:0] snap_value;

  function automatic void add_reg(int addr, logic [31:0] mask, logic [31:0] reset_value, bit cfg);
    reg_mask[addr]  = mask;
    reg_reset[addr] = reset_value;
    reg_cfg[addr]   = cfg;
  endfunction

  function automatic void build_map();
    add_reg(int'(A_CTRL), 32'h0000_0003, 32'h0000_0000, 1'b0);
    add_reg(int'(A_MODE), 32'h0000_0001, 32'h0000_0000, 1'b0);
    add_reg(int'(A_SCHED), 32'h003F_3F3F, 32'h0004_0818, 1'b1);
    add_reg(int'(A_RDIDLE), 32'h0000_FFFF, 32'h0000_0040, 1'b1);
    add_reg(int'(A_ABO), 32'h00FF_033F, 32'h0008_0010, 1'b1);
    add_reg(int'(A_REF), 32'h0000_0771, 32'h0000_0440, 1'b1);
    add_reg(int'(A_PRD_PERIOD), 32'h0000_FFFF, 32'h0000_02AA, 1'b1);
    add_reg(int'(A_PRD_CFG), 32'h0000_FFFF, 32'h0000_0520, 1'b1);
    add_reg(int'(A_PRD_ROT), 32'h0000_000F, 32'h0000_0004, 1'b0);
    for (int i = 0; i < 29; i++) begin
      logic [31:0] mask;
      mask = (i < 26) ? 32'h7FF : (i == 26) ? 32'hFFFF : 32'hF;
      add_reg(int'(A_TIMING) + 4 * i, mask, 32'(timing_default[i]), 1'b1);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      add_reg(int'(A_DOM) + 32 * d + 0, 32'h0000_FF01, 32'h0000_0101, 1'b0);
      add_reg(int'(A_DOM) + 32 * d + 4, 32'h0000_3F7F, 32'h0000_0810, 1'b0);
      add_reg(int'(A_DOM) + 32 * d + 8, 32'h0000_00FF, 32'h0000_0000, 1'b0);
      add_reg(int'(A_DOM) + 32 * d + 12, 32'h0000_FFFF, 32'h0000_0400, 1'b0);
      add_reg(int'(A_DOM) + 32 * d + 16, 32'h0007_00FF, 32'h0000_0001 | ((d % 4) << 16), 1'b0);
    end
  endfunction

  function automatic void model_reset();
    foreach (reg_reset[a]) begin
      reg_val[a] = reg_reset[a];
    end
    mode_live = 32'h0;
    rot_live  = 32'h4;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int r = 0; r < NUM_DOM_REGS; r++) begin
        dom_live[d][r] = reg_reset[int'(A_DOM)+32*d+4*r];
      end
    end
    apply_pending = 1'b0;
    flags         = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int k = 0; k < NUM_KINDS; k++) begin
        dom_count[d][k] = 0;
      end
    end
    for (int k = 0; k < NUM_GLOBAL; k++) begin
      glob_count[k] = 0;
    end
    snap_valid = 1'b0;
    snap_id    = 0;
    snap_value = '0;
  endfunction

  // Word of the block that a domain block of the map answers as
  function automatic int canonical(int addr);
    int word;
    word = addr & 32'hFFC;
    if ((word >= int'(A_DOM)) && (word < int'(A_CNT))) begin
      return int'(A_DOM) + 32 * (((word - int'(A_DOM)) / 32) % NUM_DOMAINS) + word % 32;
    end
    if ((word >= int'(A_CNT)) && (word < int'(A_GCNT))) begin
      return int'(A_CNT) + 64 * (((word - int'(A_CNT)) / 64) % NUM_DOMAINS) + word % 64;
    end
    return word;
  endfunction

  // Live value of a field whose register is wider than the build's field
  function automatic int saturate(logic [31:0] value, int width);
    int top;
    top = (1 << width) - 1;
    return (value > 32'(top)) ? top : int'(value);
  endfunction

  // Counter identity: domain * 8 + kind, or 1000 + kind for global counters
  function automatic kind_e decode(int addr, output int counter);
    int word;
    word    = canonical(addr);
    counter = -1;
    if (reg_mask.exists(word)) begin
      return K_PLAIN;
    end
    if (word == int'(A_APPLY)) begin
      return K_APPLY;
    end
    if (word == int'(A_STATUS)) begin
      return K_STATUS;
    end
    if (word == int'(A_ID)) begin
      return K_ID;
    end
    if ((word >= int'(A_CNT)) && (word < int'(A_GCNT))) begin
      int offset;
      offset = (word - int'(A_CNT)) % 64;
      if (offset < 8 * NUM_KINDS) begin
        counter = ((word - int'(A_CNT)) / 64) * 8 + offset / 8;
        return (offset % 8 == 0) ? K_CNT_LO : K_CNT_HI;
      end
    end
    if ((word >= int'(A_GCNT)) && (word < int'(A_GCNT) + 8 * NUM_GLOBAL)) begin
      counter = 1000 + (word - int'(A_GCNT)) / 8;
      return (word % 8 == 0) ? K_CNT_LO : K_CNT_HI;
    end
    return K_NONE;
  endfunction

  function automatic longint unsigned counter_value(int counter);
    if (counter >= 1000) begin
      return glob_count[counter-1000];
    end
    return dom_count[counter/8][counter%8];
  endfunction

  function automatic void counter_clear(int counter);
    if (counter >= 1000) begin
      glob_count[counter-1000] = 0;
    end else begin
      dom_count[counter/8][counter%8] = 0;
    end
    if (snap_valid && (snap_id == counter)) begin
      snap_valid = 1'b0;
    end
  endfunction

  function automatic logic [31:0] model_read(int addr);
    int    counter;
    kind_e kind;
    kind = decode(addr, counter);
    case (kind)
      K_PLAIN: return reg_val[canonical(addr)];
      K_APPLY: return {31'b0, apply_pending};
      K_STATUS:
      return {20'b0, apply_pending, mode_live[0], write_mode, episode_active, 4'b0, flags};
      K_ID: return 32'h485A_0100;
      K_CNT_LO: return counter_value(counter) [31:0];
      K_CNT_HI: begin
        if (snap_valid && (snap_id == counter)) begin
          return snap_value;
        end
        return counter_value(counter) [63:32];
      end
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit model_error(int addr, bit is_write);
    int    counter;
    kind_e kind;
    kind = decode(addr, counter);
    if (kind == K_NONE) begin
      return 1'b1;
    end
    return is_write && (kind == K_PLAIN) && reg_cfg[canonical(addr)] && reg_val[int'(A_CTRL)][0];
  endfunction

  function automatic logic [31:0] lanes(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // ===========================================================================
  // Stimulus state
  // ===========================================================================
  typedef struct {
    bit          is_write;
    int          addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    bit          abort_on_reset;
    bit          done;
    bit          aborted;
    logic [31:0] rdata;
    bit          err;
    int          wait_cycles;
  } apb_txn_t;

  apb_txn_t        apb_queue     [$];
  apb_txn_t        apb_result    [$];
  bit              apb_busy;
  apb_txn_t        apb_cur;
  bit              in_access;

  logic     [31:0] fetch_data;
  bit              fetch_err;
  logic     [31:0] fetch_high;
  bit              fetch_seen;

  int              evt_pct;
  int              focus_domain;
  int              flag_pct;
  int              quota_pulses;
  int              interval_pct;
  bit              interval_next;
  longint          reset_from;
  longint          reset_until;

  // Counter preload through a force, used to reach the carry quickly
  localparam int PRELOAD_ACT = 3 * 8 + 0;
  localparam int PRELOAD_ALERT = 6 * 8 + 1;
  localparam int STALL_DOMAIN = 9 % NUM_DOMAINS;
  localparam int BYTES_DOMAIN = 14 % NUM_DOMAINS;
  localparam int PRELOAD_STALL = STALL_DOMAIN * 8 + 2;
  localparam int PRELOAD_BYTES = BYTES_DOMAIN * 8 + 4;
  localparam int PRELOAD_EPISODE = 1000 + 2;

  int              preload_state;
  int              preload_counter;
  longint unsigned preload_value;

  // ===========================================================================
  // Event generator
  // ===========================================================================
  function automatic void drive_events();
    cmd_e col_cmds[4];
    cmd_e row_cmds[7];
    col_cmds = '{CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
    row_cmds = '{CMD_ACT, CMD_PRE, CMD_PREA, CMD_PRESB, CMD_REFAB, CMD_REFSB, CMD_RFMAB};

    issued0  = '0;
    issued1  = '0;
    if ($urandom_range(0, 99) < evt_pct) begin
      issued0.slot.valid        = 1'b1;
      issued0.slot.cmd          = col_cmds[$urandom_range(0, 3)];
      issued0.slot.trace.valid  = ($urandom_range(0, 9) != 0);
      issued0.slot.trace.domain = domain_t'($urandom());
      issued0.entry             = ENTRY_IDX_W'($urandom());
    end
    if ($urandom_range(0, 99) < evt_pct) begin
      issued1.slot.valid = 1'b1;
      issued1.slot.cmd = row_cmds[$urandom_range(0, 6)];
      issued1.slot.trace.domain = domain_t'($urandom());
      issued1.slot.trace.valid  = ((issued1.slot.cmd == CMD_ACT) || (issued1.slot.cmd == CMD_PRE)) &&
                                  ($urandom_range(0, 9) != 0);
    end
    evt_alert          = ($urandom_range(0, 99) < evt_pct) ? NUM_DOMAINS'($urandom()) : '0;
    evt_stall_valid    = ($urandom_range(0, 99) < evt_pct);
    evt_stall_domain   = domain_t'($urandom());
    evt_rfm_valid      = ($urandom_range(0, 99) < evt_pct);
    evt_rfm_domain     = domain_t'($urandom());
    evt_episode        = ($urandom_range(0, 99) < evt_pct);
    evt_prd_rfm        = ($urandom_range(0, 99) < evt_pct);

    evt_alert_periodic = ($urandom_range(0, 99) < flag_pct);
    prd_late           = ($urandom_range(0, 99) < flag_pct);
    rd_unexpected      = ($urandom_range(0, 99) < flag_pct);
    quota_over         = ($urandom_range(0, 99) < flag_pct) || (quota_pulses > 0);
    if (quota_pulses > 0) quota_pulses--;

    if ($urandom_range(0, 49) == 0) begin
      episode_active = 1'($urandom());
      write_mode     = 1'($urandom());
    end

    // Carry runs aim every event at one domain
    if (focus_domain >= 0) begin
      issued0.slot.trace.domain = domain_t'(focus_domain);
      issued1.slot.trace.domain = domain_t'(focus_domain);
      if (issued1.slot.valid && $urandom_range(0, 1)) begin
        issued1.slot.cmd         = CMD_ACT;
        issued1.slot.trace.valid = 1'b1;
      end
      evt_alert[focus_domain] = ($urandom_range(0, 99) < evt_pct);
      evt_stall_domain        = domain_t'(focus_domain);
      evt_rfm_domain          = domain_t'(focus_domain);
    end

    interval_start = interval_next || ($urandom_range(0, 999) < interval_pct);
    interval_next  = 1'b0;
  endfunction

  // ===========================================================================
  // APB master, driven at the falling edge
  // ===========================================================================
  function automatic void drive_apb();
    // A master in reset starts nothing
    if (!apb_busy && (apb_queue.size() > 0) && rst_n) begin
      apb_cur   = apb_queue.pop_front();
      apb_busy  = 1'b1;
      in_access = 1'b0;
    end else if (apb_busy && !in_access) begin
      in_access = 1'b1;
    end
    if (apb_busy) begin
      psel    = 1'b1;
      penable = in_access;
      pwrite  = apb_cur.is_write;
      paddr   = APB_ADDR_W'(apb_cur.addr);
      pwdata  = apb_cur.data;
      pstrb   = apb_cur.is_write ? apb_cur.strobe : 4'h0;
      pprot   = 3'($urandom());
    end else begin
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'($urandom());
      paddr   = APB_ADDR_W'($urandom());
      pwdata  = $urandom();
      pstrb   = 4'($urandom());
      pprot   = 3'($urandom());
    end
  endfunction

  // ===========================================================================
  // Checks and model update, at the rising edge
  // ===========================================================================
  function automatic logic [31:0] field(int addr, int lsb, int width);
    return (reg_val[addr] >> lsb) & ((32'h1 << width) - 1);
  endfunction

  function automatic void check_live();
    timing_cfg_t exp_timing;
    ctrl_cfg_t   exp_ctrl;
    dom_cfg_t    exp_dom;

    exp_timing = '0;
    for (int i = 0; i < 29; i++) begin
      int width;
      width      = (i < 26) ? 11 : (i == 26) ? 16 : 4;
      exp_timing = (exp_timing << width) | timing_cfg_t'(reg_val[int'(A_TIMING)+4*i]);
    end
    if (timing !== exp_timing) begin
      fail($sformatf("o_timing %h expected %h", timing, exp_timing));
    end

    exp_ctrl                = '0;
    exp_ctrl.enable         = reg_val[int'(A_CTRL)][0];
    exp_ctrl.ref_enable     = reg_val[int'(A_CTRL)][1];
    exp_ctrl.periodic       = mode_live[0];
    exp_ctrl.ref_same_bank  = reg_val[int'(A_REF)][0];
    exp_ctrl.ref_postpone   = 3'(field(int'(A_REF), 4, 3));
    exp_ctrl.ref_pullin     = 3'(field(int'(A_REF), 8, 3));
    exp_ctrl.stop_bound     = 6'(field(int'(A_ABO), 0, 6));
    exp_ctrl.rfm_count      = rfm_cnt_e'(field(int'(A_ABO), 8, 2));
    exp_ctrl.abo_settle     = 8'(field(int'(A_ABO), 16, 8));
    exp_ctrl.wq_high        = WQ_CNT_W'(saturate(field(int'(A_SCHED), 0, 6), WQ_CNT_W));
    exp_ctrl.wq_low         = WQ_CNT_W'(saturate(field(int'(A_SCHED), 8, 6), WQ_CNT_W));
    exp_ctrl.wr_full_margin = WQ_CNT_W'(saturate(field(int'(A_SCHED), 16, 6), WQ_CNT_W));
    exp_ctrl.rd_idle        = 16'(field(int'(A_RDIDLE), 0, 16));
    exp_ctrl.prd_period     = 16'(field(int'(A_PRD_PERIOD), 0, 16));
    exp_ctrl.prd_quiet      = 8'(field(int'(A_PRD_CFG), 0, 8));
    exp_ctrl.prd_act_cap    = 8'(field(int'(A_PRD_CFG), 8, 8));
    exp_ctrl.prd_rot_len    = rot_live[3:0];
    if (ctrl !== exp_ctrl) begin
      fail($sformatf("o_ctrl %h expected %h", ctrl, exp_ctrl));
    end

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      exp_dom.enable = dom_live[d][0][0];
      exp_dom.weight = dom_live[d][0][15:8];
      exp_dom.rd_cap = RQ_CNT_W'(saturate(dom_live[d][1][6:0], RQ_CNT_W));
      exp_dom.wr_cap = WQ_CNT_W'(saturate(dom_live[d][1][13:8], WQ_CNT_W));
      exp_dom.budget = dom_live[d][2][7:0];
      exp_dom.starve = dom_live[d][3][15:0];
      exp_dom.prd_quota = dom_live[d][4][7:0];
      exp_dom.prd_phase = dom_live[d][4][18:16];
      if (dom_cfg[d] !== exp_dom) begin
        fail($sformatf("o_dom_cfg[%0d] %h expected %h", d, dom_cfg[d], exp_dom));
      end
    end
  endfunction

  function automatic void model_write(int addr, logic [31:0] data, logic [3:0] strobe);
    int           counter;
    kind_e        kind;
    int           word;
    logic  [31:0] merged;
    kind = decode(addr, counter);
    word = canonical(addr);
    case (kind)
      K_PLAIN: begin
        merged = ((reg_val[word] & ~lanes(strobe)) | (data & lanes(strobe))) & reg_mask[word];
        if ((word == int'(A_ABO)) && (merged[9:8] == 2'd3)) begin
          merged[9:8] = 2'd2;
        end
        if (word == int'(A_PRD_ROT)) begin
          if (merged[3:0] == 4'd0) merged[3:0] = 4'd1;
          if (merged[3:0] > 4'd8) merged[3:0] = 4'd8;
        end
        if ((word >= int'(A_DOM)) && (word < int'(A_CNT)) && ((word % 32) == 16) &&
            (merged[7:0] == 8'd0)) begin
          merged[7:0] = 8'd1;
        end
        reg_val[word] = merged;
      end
      K_CNT_LO, K_CNT_HI: counter_clear(counter);
      default: ;
    endcase
  endfunction

  function automatic void count_events();
    if (issued1.slot.valid && (issued1.slot.cmd == CMD_ACT) && issued1.slot.trace.valid) begin
      dom_count[issued1.slot.trace.domain][0]++;
    end
    if (issued0.slot.valid && is_col_cmd(issued0.slot.cmd) && issued0.slot.trace.valid) begin
      dom_count[issued0.slot.trace.domain][4] += 64;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (evt_alert[d]) begin
        dom_count[d][1]++;
      end
    end
    if (evt_stall_valid) begin
      dom_count[evt_stall_domain][2]++;
    end
    if (evt_rfm_valid) begin
      dom_count[evt_rfm_domain][3]++;
    end
    if (evt_prd_rfm) begin
      glob_count[0]++;
    end
    if (issued1.slot.valid && ((issued1.slot.cmd == CMD_REFAB) || (issued1.slot.cmd == CMD_REFSB))) begin
      glob_count[1]++;
    end
    if (evt_episode) begin
      glob_count[2]++;
    end
  endfunction

  function automatic void edge_update();
    bit           apply_now;
    bit           apply_request;
    bit           done;
    logic  [31:0] done_high;
    logic  [ 3:0] clear;
    int           counter;
    kind_e        kind;

    // Reset: nothing is accepted and every register returns to its reset value
    if (!rst_n) begin
      if (pready !== 1'b0) begin
        fail("PREADY high during reset");
      end
      if (apb_busy && apb_cur.abort_on_reset) begin
        apb_cur.aborted = 1'b1;
        apb_cur.done    = 1'b1;
        apb_result.push_back(apb_cur);
        apb_busy = 1'b0;
      end
      model_reset();
      fetch_seen = 1'b0;
      return;
    end

    check_live();

    // Transfer completion
    done          = 1'b0;
    apply_request = 1'b0;
    clear         = '0;
    if (apb_busy && in_access) begin
      if (pready === 1'b1) begin
        done = 1'b1;
        if (!fetch_seen) begin
          fail("PREADY high with no setup cycle seen");
        end
        if (pslverr !== fetch_err) begin
          fail($sformatf("PSLVERR %0b expected %0b at %h", pslverr, fetch_err, apb_cur.addr));
        end
        if (!apb_cur.is_write && (prdata !== fetch_data)) begin
          fail($sformatf("read %h = %h expected %h", apb_cur.addr, prdata, fetch_data));
        end
        apb_cur.rdata = prdata;
        apb_cur.err   = pslverr;
        done_high     = fetch_high;
      end else begin
        apb_cur.wait_cycles++;
        if (fetch_seen) begin
          fail($sformatf("wait state at %h", apb_cur.addr));
        end
      end
    end

    // Read data is looked up in the cycle before the access completes
    if (psel) begin
      fetch_data = model_read(int'(paddr));
      fetch_err  = model_error(int'(paddr), pwrite);
      kind       = decode(int'(paddr), counter);
      fetch_high = (counter >= 0) ? counter_value(counter) [63:32] : 32'h0;
    end

    // Next state
    apply_now = apply_pending && (!reg_val[int'(A_CTRL)][0] || interval_start);
    if (apply_now) begin
      mode_live = reg_val[int'(A_MODE)];
      rot_live  = reg_val[int'(A_PRD_ROT)];
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int r = 0; r < NUM_DOM_REGS; r++) begin
          dom_live[d][r] = reg_val[int'(A_DOM)+32*d+4*r];
        end
      end
    end

    count_events();

    if (done && !apb_cur.err) begin
      kind = decode(apb_cur.addr, counter);
      if (apb_cur.is_write) begin
        model_write(apb_cur.addr, apb_cur.data, apb_cur.strobe);
        if ((kind == K_APPLY) && apb_cur.strobe[0] && apb_cur.data[0]) begin
          apply_request = 1'b1;
        end
        if ((kind == K_STATUS) && apb_cur.strobe[0]) begin
          clear = apb_cur.data[3:0];
        end
      end else if (kind == K_CNT_LO) begin
        snap_valid = 1'b1;
        snap_id    = counter;
        snap_value = done_high;
      end
    end

    apply_pending = apply_request || (apply_pending && !apply_now);
    flags = {quota_over, rd_unexpected, prd_late, evt_alert_periodic} | (flags & ~clear);

    if (done) begin
      apb_cur.done = 1'b1;
      apb_result.push_back(apb_cur);
      apb_busy = 1'b0;
    end
    fetch_seen = psel;
  endfunction

  // ===========================================================================
  // Clock loop
  // ===========================================================================
  initial begin
    rst_n          = 1'b0;
    apb_busy       = 1'b0;
    in_access      = 1'b0;
    fetch_seen     = 1'b0;
    episode_active = 1'b0;
    write_mode     = 1'b0;
    interval_next  = 1'b0;
    evt_pct        = 0;
    focus_domain   = -1;
    flag_pct       = 0;
    quota_pulses   = 0;
    interval_pct   = 0;
    reset_from     = 0;
    reset_until    = 4;
    forever begin
      @(negedge clk);
      rst_n = !((cycle >= reset_from) && (cycle < reset_until));
      drive_events();
      drive_apb();
      preload_step();
      @(posedge clk);
      edge_update();
      preload_model();
      cycle++;
    end
  end

  // ===========================================================================
  // Counter preload
  // ===========================================================================
  // Forces the internal halves of one counter for a single edge and moves the
  // model to the same value, so that a low word carry is reached in a few
  // cycles. The model value is the stimulus here, never a read of the design.
  function automatic void preload_force();
    logic [31:0] low;
    logic [31:0] high;
    low  = preload_value[31:0];
    high = preload_value[63:32];
    $assertoff(0, u_dut.u_counters);
    case (preload_counter)
      PRELOAD_ACT: begin
        force u_dut.u_counters.u_act.low_r[3] = low;
        force u_dut.u_counters.u_act.high_r[3] = high;
      end
      PRELOAD_ALERT: begin
        force u_dut.u_counters.g_alert[6].u_alert.low_r = low;
        force u_dut.u_counters.g_alert[6].u_alert.high_r = high;
      end
      PRELOAD_STALL: begin
        force u_dut.u_counters.u_stall.low_r[STALL_DOMAIN] = low;
        force u_dut.u_counters.u_stall.high_r[STALL_DOMAIN] = high;
      end
      PRELOAD_BYTES: begin
        force u_dut.u_counters.u_bytes.low_r[BYTES_DOMAIN] = low;
        force u_dut.u_counters.u_bytes.high_r[BYTES_DOMAIN] = high;
      end
      default: begin
        force u_dut.u_counters.g_global[2].u_count.low_r = low;
        force u_dut.u_counters.g_global[2].u_count.high_r = high;
      end
    endcase
  endfunction

  function automatic void preload_release();
    release u_dut.u_counters.u_act.low_r[3];
    release u_dut.u_counters.u_act.high_r[3];
    release u_dut.u_counters.g_alert[6].u_alert.low_r;
    release u_dut.u_counters.g_alert[6].u_alert.high_r;
    release u_dut.u_counters.u_stall.low_r[STALL_DOMAIN];
    release u_dut.u_counters.u_stall.high_r[STALL_DOMAIN];
    release u_dut.u_counters.u_bytes.low_r[BYTES_DOMAIN];
    release u_dut.u_counters.u_bytes.high_r[BYTES_DOMAIN];
    release u_dut.u_counters.g_global[2].u_count.low_r;
    release u_dut.u_counters.g_global[2].u_count.high_r;
  endfunction

  // Force at one falling edge, release at the next, assertions back on at
  // the one after. The model takes the value at the edge in between.
  function automatic void preload_step();
    case (preload_state)
      1: begin
        preload_force();
        preload_state = 2;
      end
      2: begin
        preload_release();
        preload_state = 3;
      end
      3: begin
        $asserton(0, u_dut.u_counters);
        preload_state = 0;
      end
      default: ;
    endcase
  endfunction

  function automatic void preload_model();
    if (preload_state == 2) begin
      if (preload_counter >= 1000) begin
        glob_count[preload_counter-1000] = preload_value;
      end else begin
        dom_count[preload_counter/8][preload_counter%8] = preload_value;
      end
    end
  endfunction

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  task automatic take_result(output apb_txn_t result);
    wait (apb_result.size() > 0);
    result = apb_result.pop_front();
  endtask

  // Reset held from cycle first to cycle last - 1 after the next falling edge
  task automatic schedule_reset(int first, int last);
    @(negedge clk);
    reset_from  = cycle + first;
    reset_until = cycle + last;
  endtask

  task automatic apb(input bit is_write, input int addr, input logic [31:0] data,
                     input logic [3:0] strobe, output apb_txn_t result);
    apb_txn_t txn;
    txn          = '{default: 0};
    txn.is_write = is_write;
    txn.addr     = addr;
    txn.data     = data;
    txn.strobe   = strobe;
    apb_queue.push_back(txn);
    take_result(result);
  endtask

  task automatic apb_write(int addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    apb_txn_t result;
    apb(1'b1, addr, data, strobe, result);
  endtask

  task automatic apb_write_err(int addr, logic [31:0] data, bit expect_err);
    apb_txn_t result;
    apb(1'b1, addr, data, 4'hF, result);
    if (result.err != expect_err) begin
      fail($sformatf("write %h PSLVERR %0b expected %0b", addr, result.err, expect_err));
    end
  endtask

  task automatic apb_read(int addr, output logic [31:0] data, output bit err);
    apb_txn_t result;
    apb(1'b0, addr, 32'h0, 4'h0, result);
    data = result.rdata;
    err  = result.err;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Every mapped word, in address order
  function automatic void mapped_words(ref int words[$]);
    int counter;
    words.delete();
    for (int a = 0; a < 4096; a += 4) begin
      if (decode(a, counter) != K_NONE) begin
        words.push_back(a);
      end
    end
  endfunction

  task automatic read_all();
    int          words[$];
    logic [31:0] data;
    bit          err;
    mapped_words(words);
    foreach (words[i]) begin
      apb_read(words[i], data, err);
      if (err) begin
        fail($sformatf("read of mapped word %h gave PSLVERR", words[i]));
      end
    end
  endtask

  function automatic int random_mapped();
    int words[$];
    mapped_words(words);
    return words[$urandom_range(0, words.size()-1)];
  endfunction

  function automatic int random_addr();
    int counter;
    int addr;
    case ($urandom_range(
        0, 5
    ))
      0: addr = $urandom_range(0, 16'h3F);
      1: addr = int'(A_TIMING) + $urandom_range(0, 32 * 4);
      2: addr = int'(A_DOM) + $urandom_range(0, 16'h1FF);
      3: addr = int'(A_CNT) + $urandom_range(0, 16'h3FF);
      4: addr = int'(A_GCNT) + $urandom_range(0, 16'h3F);
      default: addr = $urandom_range(0, 16'hFFF);
    endcase
    void'(decode(addr, counter));
    return addr & 32'hFFF;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    logic [31:0] data;
    bit          err;
    read_all();
    apb_read(int'(A_ID), data, err);
    if (data != 32'h485A_0100) begin
      fail($sformatf("ID %h", data));
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg_t expected;
      expected           = DOM_CFG_RESET;
      expected.prd_phase = 3'(d % 4);
      if (dom_cfg[d] !== expected) begin
        fail($sformatf("domain %0d live reset value differs from the package constant", d));
      end
    end
    if ((timing !== TIMING_RESET) || (ctrl.prd_rot_len !== 4'(PRD_ROT_RESET))) begin
      fail("live reset values differ from the package constants");
    end
  endtask

  task automatic test_access();
    int words[$];
    mapped_words(words);
    for (int round = 0; round < 3; round++) begin
      foreach (words[i]) begin
        if (words[i] != int'(A_CTRL)) begin
          apb_write(words[i], $urandom(), (round == 0) ? 4'hF : 4'($urandom()));
        end
      end
      read_all();
    end
    // Reserved RFM count and byte lanes of the CTRL register
    apb_write(int'(A_ABO), 32'hFFFF_FFFF);
    apb_write(int'(A_CTRL), 32'h0000_0002, 4'h1);
    apb_write(int'(A_CTRL), 32'h0000_0001, 4'hE);
    read_all();
  endtask

  task automatic test_pslverr();
    logic [31:0] data;
    bit          err;
    int          holes    [$];
    int          cfg_words[$];
    int          counter;

    holes = '{
        12'h02C,
        12'h030,
        12'h038,
        12'h0B4,
        12'h0B8,
        12'h1FC,
        12'h214,
        12'h21C,
        12'h3F4,
        12'h3FC,
        12'h428,
        12'h43C,
        12'h7E8,
        12'h7FC,
        12'h818,
        12'h81C,
        12'h840,
        12'hFFC
    };
    foreach (holes[i]) begin
      apb_write_err(holes[i], 32'hFFFF_FFFF, 1'b1);
      apb_read(holes[i], data, err);
      if (!err || (data != 0)) begin
        fail($sformatf("unmapped read %h gave %h err %0b", holes[i], data, err));
      end
    end
    for (int i = 0; i < 200; i++) begin
      int addr;
      addr = $urandom_range(0, 4095);
      if (decode(addr, counter) == K_NONE) begin
        apb_write_err(addr, $urandom(), 1'b1);
        apb_read(addr, data, err);
      end
    end

    // Configuration is locked while enabled, the rest stays writable
    apb_write(int'(A_CTRL), 32'h1);
    foreach (reg_cfg[a]) begin
      if (reg_cfg[a]) begin
        cfg_words.push_back(a);
      end
    end
    foreach (cfg_words[i]) begin
      apb_write_err(cfg_words[i], $urandom(), 1'b1);
    end
    apb_write_err(int'(A_MODE), 32'h1, 1'b0);
    apb_write_err(int'(A_DOM) + 32 * 3 + 8, 32'h55, 1'b0);
    apb_write_err(int'(A_STATUS), 32'h7, 1'b0);
    apb_write_err(int'(A_ID), 32'h0, 1'b0);
    apb_write_err(int'(A_CNT) + 8, 32'h0, 1'b0);
    read_all();
    apb_write(int'(A_CTRL), 32'h0);
    foreach (cfg_words[i]) begin
      apb_write_err(cfg_words[i], $urandom(), 1'b0);
    end
    read_all();
  endtask

  task automatic test_apply();
    logic [31:0] data;
    bit          err;

    // Disabled: the copy happens in the cycle after the APPLY write
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      apb_write(int'(A_DOM) + 32 * d + 0, $urandom());
      apb_write(int'(A_DOM) + 32 * d + 4, $urandom());
      apb_write(int'(A_DOM) + 32 * d + 8, $urandom());
      apb_write(int'(A_DOM) + 32 * d + 12, $urandom());
      apb_write(int'(A_DOM) + 32 * d + 16, $urandom());
    end
    apb_write(int'(A_MODE), 32'h1);
    apb_write(int'(A_PRD_ROT), 32'($urandom_range(0, 15)));
    read_all();
    apb_write(int'(A_APPLY), 32'h1);
    apb_read(int'(A_APPLY), data, err);
    apb_read(int'(A_APPLY), data, err);
    if (data != 0) begin
      fail("APPLY still pending while disabled");
    end
    if (dom_cfg[5] !== DOM_CFG_RESET && ctrl.periodic !== 1'b1) begin
      fail("apply did not reach the live set");
    end

    // Enabled: the copy waits for the interval boundary
    apb_write(int'(A_CTRL), 32'h3);
    for (int round = 0; round < 4; round++) begin
      apb_write(int'(A_DOM) + 32 * round + 8, $urandom());
      apb_write(int'(A_DOM) + 32 * round + 16, $urandom());
      apb_write(int'(A_PRD_ROT), 32'($urandom_range(0, 15)));
      apb_write(int'(A_MODE), 32'(round % 2));
      apb_write(int'(A_APPLY), 32'h0);
      apb_write(int'(A_APPLY), 32'h1, 4'h2);
      apb_write(int'(A_APPLY), 32'h1);
      for (int i = 0; i < 10 + round; i++) begin
        apb_read(int'(A_APPLY), data, err);
        if (data != 1) begin
          fail("APPLY not pending before the boundary");
        end
        apb_read(int'(A_STATUS), data, err);
      end
      interval_next = 1'b1;
      apb_read(int'(A_STATUS), data, err);
      apb_read(int'(A_APPLY), data, err);
      apb_read(int'(A_APPLY), data, err);
      if (data != 0) begin
        fail("APPLY pending after the boundary");
      end
      read_all();
    end

    // A boundary in the cycle of the APPLY write does not count
    fork
      apb_write(int'(A_APPLY), 32'h1);
      begin
        wait (psel && penable);
        interval_next = 1'b1;
      end
    join
    wait_cycles(3);
    apb_read(int'(A_APPLY), data, err);
    interval_next = 1'b1;
    wait_cycles(3);
    apb_read(int'(A_APPLY), data, err);
    apb_write(int'(A_CTRL), 32'h0);
    read_all();
  endtask

  task automatic test_sticky();
    logic [31:0] data;
    bit          err;
    flag_pct = 10;
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(0, 1) == 0) begin
        apb_write(int'(A_STATUS), $urandom(), 4'($urandom()));
      end else begin
        apb_read(int'(A_STATUS), data, err);
      end
      if (i == 200) begin
        flag_pct = 60;
      end
    end
    flag_pct = 0;
    apb_read(int'(A_STATUS), data, err);
    apb_write(int'(A_STATUS), 32'hFFFF_FFFF);
    apb_read(int'(A_STATUS), data, err);
    if (data[3:0] != 0) begin
      fail("flags not cleared");
    end
  endtask

  task automatic test_counters();
    logic [31:0] data;
    bit          err;
    int          addr;
    evt_pct = 30;
    for (int i = 0; i < 3000; i++) begin
      if ($urandom_range(0, 1) == 0) begin
        addr = int'(A_CNT) + 64 * $urandom_range(0, 15) + 8 * $urandom_range(0, 4);
      end else begin
        addr = int'(A_GCNT) + 8 * $urandom_range(0, 2);
      end
      case ($urandom_range(
          0, 9
      ))
        0: apb_write(addr + 4 * $urandom_range(0, 1), $urandom(), 4'($urandom()));
        1: apb_read(addr + 4, data, err);
        default: begin
          apb_read(addr, data, err);
          apb_read(addr + 4, data, err);
        end
      endcase
    end
    evt_pct = 0;
    wait_cycles(2);
    read_all();
  endtask

  task automatic test_carry();
    logic            [31:0] data;
    bit                     err;
    int                     targets[5];
    int                     target;
    int                     addr;
    longint unsigned        start;
    targets = '{PRELOAD_ACT, PRELOAD_ALERT, PRELOAD_STALL, PRELOAD_BYTES, PRELOAD_EPISODE};
    for (int round = 0; round < 15; round++) begin
      target = targets[round%5];
      if (target >= 1000) begin
        addr = int'(A_GCNT) + 8 * (target - 1000);
      end else begin
        addr = int'(A_CNT) + 64 * (target / 8) + 8 * (target % 8);
      end
      start = {32'($urandom()), 32'hFFFF_FFFF - 32'($urandom_range(0, 20))};
      if ((target % 8) == 4) begin
        start[5:0]  = '0;
        start[31:0] = 32'hFFFF_FFC0 - 32'(64 * $urandom_range(0, 20));
      end
      if (round < 5) begin
        start[63:32] = '0;
      end
      evt_pct = 0;
      wait_cycles(2);
      preload_counter = target;
      preload_value   = start;
      preload_state   = 1;
      wait (preload_state == 0);
      evt_pct      = 90;
      focus_domain = (target >= 1000) ? -1 : target / 8;
      for (int i = 0; i < 40; i++) begin
        apb_read(addr, data, err);
        apb_read(addr + 4, data, err);
      end
      evt_pct      = 0;
      focus_domain = -1;
      wait_cycles(2);
      apb_read(addr, data, err);
      apb_read(addr + 4, data, err);
      if (data == start[63:32]) begin
        fail($sformatf("no carry reached in round %0d", round));
      end
      apb_write(addr + 4 * (round % 2), 32'h0);
      apb_read(addr, data, err);
      apb_read(addr + 4, data, err);
    end
  endtask

  task automatic test_first_cycle();
    apb_txn_t        result;
    apb_txn_t        txn;
    logic     [31:0] data;
    bit              err;

    // Setup phase in the first cycle after reset, no wait state
    apb_write(int'(A_SCHED), 32'h0012_3456);
    wait (rst_n);
    schedule_reset(1, 4);
    wait (!rst_n);
    txn          = '{default: 0};
    txn.is_write = 1'b0;
    txn.addr     = int'(A_SCHED);
    apb_queue.push_back(txn);
    take_result(result);
    if ((result.wait_cycles != 0) || (result.rdata != 32'h0004_0818)) begin
      fail($sformatf(
           "first access after reset: %0d waits, data %h", result.wait_cycles, result.rdata));
    end
    apb_write(int'(A_SCHED), 32'h0012_3456);
    read_all();

    // A write whose setup phase is in the first cycle after reset
    schedule_reset(1, 3);
    wait (!rst_n);
    apb_queue.push_back('{is_write: 1, addr: int'(A_RDIDLE), data: 32'h0000_1234, strobe: 4'hF,
                        default: 0});
    take_result(result);
    if (result.wait_cycles != 0) begin
      fail("write after reset waited");
    end
    apb_read(int'(A_RDIDLE), data, err);
    if (data != 32'h1234) begin
      fail($sformatf("RDIDLE %h after first-cycle write", data));
    end
  endtask

  task automatic test_reset_mid();
    apb_txn_t        result;
    logic     [31:0] data;
    bit              err;

    // Master holds its access phase through reset: PREADY stays low, then the
    // transfer completes after reset against the reset state
    evt_pct  = 20;
    flag_pct = 20;
    apb_write(int'(A_PRD_CFG), 32'h0000_ABCD);
    apb_queue.push_back('{is_write: 1, addr: int'(A_PRD_PERIOD), data: 32'h0000_7777,
                        strobe: 4'h3, default: 0});
    wait (psel && penable);
    schedule_reset(0, 3);
    take_result(result);
    if (result.wait_cycles == 0) begin
      fail("held transfer completed inside reset");
    end
    apb_read(int'(A_PRD_CFG), data, err);
    if (data != 32'h0000_0520) begin
      fail($sformatf("PRD_CFG %h not reset", data));
    end
    apb_read(int'(A_PRD_PERIOD), data, err);
    if (data != 32'h0000_7777) begin
      fail($sformatf("held write lost, PRD_PERIOD %h", data));
    end

    // Held read through reset returns the reset value
    apb_write(int'(A_RDIDLE), 32'h0000_0099);
    apb_queue.push_back('{is_write: 0, addr: int'(A_RDIDLE), default: 0});
    wait (psel && !penable);
    schedule_reset(0, 2);
    take_result(result);
    if (result.rdata != 32'h40) begin
      fail($sformatf("held read returned %h", result.rdata));
    end

    // Master abandons its transfer in reset: the write has no effect
    apb_write(int'(A_CNT) + 16, 32'h0);
    apb_queue.push_back('{is_write: 1, addr: int'(A_REF), data: 32'h0000_0001, strobe: 4'hF,
                        abort_on_reset: 1, default: 0});
    wait (psel && !penable);
    schedule_reset(0, 5);
    take_result(result);
    if (!result.aborted) begin
      fail("abandoned transfer completed");
    end
    read_all();
    evt_pct  = 0;
    flag_pct = 0;
  endtask

  // Periodic rotation and quota registers, with values from the register table
  task automatic expect_read(int addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    bit          err;
    apb_read(addr, data, err);
    if (err || ((data & mask) !== expected)) begin
      fail($sformatf("read %h = %h err %0b, expected %h", addr, data, err, expected));
    end
  endtask

  task automatic test_prd_regs();
    int rot_in [6] = '{0, 1, 5, 8, 9, 15};
    int rot_out[6] = '{1, 1, 5, 8, 8, 8};
    int dom;

    expect_read(int'(A_PRD_ROT), 32'h4);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      expect_read(int'(A_DOM) + 32 * d + 16, 32'h1 | 32'((d % 4) << 16));
    end

    // Stored values and clamps, shadow only until the apply
    foreach (rot_in[i]) begin
      apb_write(int'(A_PRD_ROT), 32'hFFFF_FFF0 | 32'(rot_in[i]));
      expect_read(int'(A_PRD_ROT), 32'(rot_out[i]));
      if (ctrl.prd_rot_len !== 4'd4) fail("ROT_LEN live before the apply");
    end
    dom = $urandom_range(0, NUM_DOMAINS - 1);
    apb_write(int'(A_DOM) + 32 * dom + 16, 32'h0);
    expect_read(int'(A_DOM) + 32 * dom + 16, 32'h0000_0001);
    apb_write(int'(A_DOM) + 32 * dom + 16, 32'hFFFF_FFFF);
    expect_read(int'(A_DOM) + 32 * dom + 16, 32'h0007_00FF);
    apb_write(int'(A_DOM) + 32 * dom + 16, 32'h0002_0000, 4'h4);
    expect_read(int'(A_DOM) + 32 * dom + 16, 32'h0002_00FF);
    apb_write(int'(A_DOM) + 32 * dom + 16, 32'h0005_0000, 4'h3);
    expect_read(int'(A_DOM) + 32 * dom + 16, 32'h0002_0001);
    if (dom_cfg[dom].prd_quota !== 8'd1 || dom_cfg[dom].prd_phase !== 3'(dom % 4)) begin
      fail("DOM_PRD live before the apply");
    end

    // Enabled: both take effect at the interval boundary
    apb_write(int'(A_CTRL), 32'h1);
    apb_write(int'(A_APPLY), 32'h1);
    wait_cycles(20);
    if (ctrl.prd_rot_len !== 4'd4 || dom_cfg[dom].prd_quota !== 8'd1) begin
      fail("periodic registers live before the boundary");
    end
    interval_next = 1'b1;
    wait_cycles(3);
    if (ctrl.prd_rot_len !== 4'd8 || dom_cfg[dom].prd_quota !== 8'd1 ||
        dom_cfg[dom].prd_phase !== 3'd2) begin
      fail($sformatf(
           "after the boundary ROT_LEN %0d QUOTA %0d PHASE %0d",
           ctrl.prd_rot_len,
           dom_cfg[dom].prd_quota,
           dom_cfg[dom].prd_phase
           ));
    end
    apb_write(int'(A_CTRL), 32'h0);

    // QUOTA_OVER is sticky and write-one-to-clear like the other flags
    flag_pct     = 0;
    quota_pulses = 1;
    wait_cycles(3);
    expect_read(int'(A_STATUS), 32'h0000_0008, 32'hF);
    apb_write(int'(A_STATUS), 32'h0000_0007);
    expect_read(int'(A_STATUS), 32'h0000_0008, 32'hF);
    apb_write(int'(A_STATUS), 32'h0000_0008);
    expect_read(int'(A_STATUS), 32'h0000_0000, 32'hF);
    read_all();
  endtask

  // ===========================================================================
  // Register header against the register table
  // ===========================================================================
  longint unsigned hdr[string];

  function automatic void hdr_expect(string name, longint unsigned value);
    if (!hdr.exists(name)) begin
      fail($sformatf("header lacks %s", name));
    end else if (hdr[name] != value) begin
      fail($sformatf("header %s = %h, expected %h", name, hdr[name], value));
    end
  endfunction

  // Every field of a register: shift at the mask's lowest bit, masks disjoint
  // and together equal to the writable bits of the table
  function automatic void hdr_fields(string prefix, logic [31:0] expected, string skip = "");
    logic [31:0] all_masks;
    all_masks = '0;
    foreach (hdr[name]) begin
      string field;
      if ((name.len() <= prefix.len()) || (name.substr(0, prefix.len() - 1) != prefix)) continue;
      if ((name.len() < 5) || (name.substr(name.len() - 5, name.len() - 1) != "_MASK")) continue;
      if (name == skip) continue;
      field = name.substr(0, name.len() - 6);
      if ((all_masks & 32'(hdr[name])) != 0) fail($sformatf("header mask %s overlaps", name));
      all_masks |= 32'(hdr[name]);
      if (!hdr.exists({field, "_SHIFT"})) begin
        fail($sformatf("header lacks %s_SHIFT", field));
      end else if ((32'(hdr[name]) >> hdr[{field, "_SHIFT"}]) % 2 != 1) begin
        fail($sformatf("header %s_SHIFT does not match its mask", field));
      end
    end
    if (all_masks != expected) begin
      fail($sformatf("header fields %s* cover %h, expected %h", prefix, all_masks, expected));
    end
  endfunction

  task automatic test_header();
    string path;
    string line;
    string name;
    string text;
    int fd;
    int lines;
    string global_names[12] = '{
        "CTRL",
        "APPLY",
        "MODE",
        "STATUS",
        "SCHED",
        "RDIDLE",
        "ABO",
        "REF",
        "PRD_PERIOD",
        "PRD_CFG",
        "PRD_ROT",
        "ID"
    };
    int global_addr[12] = '{
        'h000,
        'h004,
        'h008,
        'h00C,
        'h010,
        'h014,
        'h018,
        'h01C,
        'h020,
        'h024,
        'h028,
        'h03C
    };
    string dom_names[5] = '{"CTRL", "CAPS", "BUDGET", "STARVE", "PRD"};
    string timing_names[29] = '{
        "T_RCD",
        "T_RP",
        "T_RAS",
        "T_RC",
        "T_CL",
        "T_CWL",
        "T_RRD_S",
        "T_RRD_L",
        "T_FAW",
        "T_CCD_S",
        "T_CCD_L",
        "T_CCD_L_WR",
        "T_WR",
        "T_RTP",
        "T_RTW",
        "T_WTR_S",
        "T_WTR_L",
        "T_RTRS",
        "T_RDRD_DR",
        "T_WRWR_DR",
        "T_RDWR_DR",
        "T_WRRD_DR",
        "T_RFC1",
        "T_RFCSB",
        "T_RREFD",
        "T_RFM",
        "T_REFI",
        "T_WRDATA",
        "T_RDDATA_EN"
    };

    if (!$value$plusargs("HEADER=%s", path)) path = "sw/hz_ddr5_mc_regs.h";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    lines = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      longint unsigned value;
      if ($sscanf(line, "#define %s %s", name, text) != 2) continue;
      if ((name.len() == 0) || (text.len() == 0)) continue;
      if ((text.len() > 2) && (text.substr(0, 1) == "0x")) begin
        if ($sscanf(text.substr(2, text.len() - 1), "%h", value) != 1) continue;
      end else if ((text[0] >= "0") && (text[0] <= "9")) begin
        if ($sscanf(text, "%d", value) != 1) continue;
      end else begin
        continue;
      end
      hdr[name] = value;
      lines++;
    end
    $fclose(fd);
    if (lines < 100) fail($sformatf("only %0d numeric defines in %s", lines, path));

    // Global registers
    foreach (global_names[i]) begin
      hdr_expect({"HZ_REG_", global_names[i]}, longint'(global_addr[i]));
      if (reg_mask.exists(global_addr[i])) begin
        hdr_expect({"HZ_", global_names[i], "_RESET"}, longint'(reg_reset[global_addr[i]]));
        hdr_fields({"HZ_", global_names[i], "_"}, reg_mask[global_addr[i]]);
      end
    end
    hdr_expect("HZ_APPLY_RESET", 0);
    hdr_expect("HZ_STATUS_RESET", 0);
    hdr_expect("HZ_STATUS_W1C_MASK", 'hF);
    hdr_expect("HZ_STATUS_QUOTA_OVER_MASK", 'h8);
    hdr_fields("HZ_STATUS_", 32'h0000_0F0F, "HZ_STATUS_W1C_MASK");
    hdr_fields("HZ_APPLY_", 32'h0000_0001);
    hdr_expect("HZ_ID_VALUE", 'h485A_0100);
    hdr_expect("HZ_PRD_ROT_ROT_LEN_MAX", 8);

    // Domain registers
    hdr_expect("HZ_NUM_DOMAINS", MAP_DOMAINS);
    hdr_expect("HZ_REG_DOM_BASE", longint'(A_DOM));
    hdr_expect("HZ_DOM_STRIDE", 32);
    foreach (dom_names[r]) begin
      hdr_expect({"HZ_DOM_", dom_names[r], "_OFFSET"}, 4 * r);
      hdr_fields({"HZ_DOM_", dom_names[r], "_"}, reg_mask[int'(A_DOM)+4*r]);
      if (r < 4)
        hdr_expect({"HZ_DOM_", dom_names[r], "_RESET"}, longint'(reg_reset[int'(A_DOM)+4*r]));
    end

    // Timing registers
    hdr_expect("HZ_REG_TIMING_BASE", longint'(A_TIMING));
    hdr_expect("HZ_TIMING_STRIDE", 4);
    hdr_expect("HZ_NUM_TIMING_REGS", 29);
    foreach (timing_names[i]) begin
      hdr_expect({"HZ_TIMING_", timing_names[i]}, i);
      hdr_expect({"HZ_TIMING_", timing_names[i], "_RESET"}, timing_default[i]);
    end

    // Counters
    hdr_expect("HZ_REG_CNT_BASE", longint'(A_CNT));
    hdr_expect("HZ_CNT_STRIDE", 64);
    hdr_expect("HZ_CNT_PAIR_STRIDE", 8);
    hdr_expect("HZ_CNT_HI_OFFSET", 4);
    hdr_expect("HZ_NUM_DOM_CNT", NUM_KINDS);
    hdr_expect("HZ_REG_GCNT_BASE", longint'(A_GCNT));
    hdr_expect("HZ_NUM_GLOBAL_CNT", NUM_GLOBAL);
  endtask

  // SCHED and DOM_CAPS fields at the bit positions of the register table,
  // whole and by byte lane, in every domain block of the map. The model
  // checks the live values in every cycle.
  task automatic test_field_places();
    int caps;
    int alias_caps;

    expect_read(int'(A_SCHED), 32'h0004_0818);
    apb_write(int'(A_SCHED), 32'h0002_0406);
    expect_read(int'(A_SCHED), 32'h0002_0406);
    apb_write(int'(A_SCHED), 32'hFFFF_FF18, 4'h1);
    expect_read(int'(A_SCHED), 32'h0002_0418);
    apb_write(int'(A_SCHED), 32'hFFFF_FFFF, 4'h2);
    expect_read(int'(A_SCHED), 32'h0002_3F18);
    apb_write(int'(A_SCHED), 32'hC035_0000, 4'hC);
    expect_read(int'(A_SCHED), 32'h0035_3F18);
    apb_write(int'(A_SCHED), 32'h0004_0818);

    for (int d = 0; d < MAP_DOMAINS; d++) begin
      expect_read(int'(A_DOM) + 32 * d + 4, 32'h0000_0810);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      caps = int'(A_DOM) + 32 * d + 4;
      alias_caps = caps + 32 * NUM_DOMAINS;
      apb_write(caps, 32'h0000_0810);
      expect_read(caps, 32'h0000_0810);
      apb_write(caps, 32'hFFFF_FFFF);
      expect_read(caps, 32'h0000_3F7F);
      apb_write(caps, 32'h0000_2A05, 4'h2);
      expect_read(caps, 32'h0000_2A7F);
      apb_write(caps, 32'h0000_1740, 4'h1);
      expect_read(caps, 32'h0000_2A40);
      if (d + NUM_DOMAINS < MAP_DOMAINS) begin
        expect_read(alias_caps, 32'h0000_2A40);
        apb_write(alias_caps, 32'h0000_0C21);
        expect_read(caps, 32'h0000_0C21);
      end
    end
    apb_write(int'(A_APPLY), 32'h1);
    wait_cycles(3);
    read_all();
  endtask

  task automatic test_random();
    logic [31:0] data;
    bit          err;
    evt_pct      = 20;
    flag_pct     = 5;
    interval_pct = 20;
    for (int i = 0; i < 6000; i++) begin
      int addr;
      addr = ($urandom_range(0, 3) == 0) ? random_addr() : random_mapped();
      case ($urandom_range(
          0, 19
      ))
        0: apb_write(int'(A_CTRL), 32'($urandom_range(0, 3)));
        1: apb_write(int'(A_APPLY), 32'h1);
        2, 3, 4, 5, 6: apb_write(addr, $urandom(), 4'($urandom()));
        default: apb_read(addr, data, err);
      endcase
      if ($urandom_range(0, 999) == 0) begin
        @(negedge clk);
        reset_from  = cycle + $urandom_range(0, 3);
        reset_until = reset_from + $urandom_range(1, 4);
      end
    end
    evt_pct      = 0;
    flag_pct     = 0;
    interval_pct = 0;
    read_all();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    errors        = 0;
    cycle         = 0;
    preload_state = 0;
    build_map();
    model_reset();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    wait (cycle == 6);

    case (test_name)
      "reset_values": test_reset_values();
      "access":       test_access();
      "pslverr":      test_pslverr();
      "apply":        test_apply();
      "sticky":       test_sticky();
      "counters":     test_counters();
      "carry":        test_carry();
      "first_cycle":  test_first_cycle();
      "reset_mid":    test_reset_mid();
      "random":       test_random();
      "prd_regs":     test_prd_regs();
      "header":       test_header();
      "field_places": test_field_places();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(4);

    report();
    $finish;
  end

endmodule
