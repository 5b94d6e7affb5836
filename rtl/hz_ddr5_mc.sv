// =============================================================================
// hz_ddr5_mc.sv : DDR5 subchannel memory controller top
// =============================================================================

module hz_ddr5_mc
  import hz_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // AXI4 write address
  input  logic                     i_axi_awvalid,
  output logic                     o_axi_awready,
  input  logic [AXI_ID_W-1:0]      i_axi_awid,
  input  logic [AXI_ADDR_W-1:0]    i_axi_awaddr,
  input  logic [AXI_LEN_W-1:0]     i_axi_awlen,
  input  logic [2:0]               i_axi_awsize,
  input  logic [1:0]               i_axi_awburst,
  input  logic                     i_axi_awlock,
  input  logic [3:0]               i_axi_awcache,
  input  logic [2:0]               i_axi_awprot,
  input  logic [3:0]               i_axi_awqos,
  input  logic [3:0]               i_axi_awregion,
  input  logic [AXI_USER_W-1:0]    i_axi_awuser,

  // AXI4 write data
  input  logic                     i_axi_wvalid,
  output logic                     o_axi_wready,
  input  logic [AXI_DATA_W-1:0]    i_axi_wdata,
  input  logic [AXI_STRB_W-1:0]    i_axi_wstrb,
  input  logic                     i_axi_wlast,

  // AXI4 write response
  output logic                     o_axi_bvalid,
  input  logic                     i_axi_bready,
  output logic [AXI_ID_W-1:0]      o_axi_bid,
  output logic [1:0]               o_axi_bresp,

  // AXI4 read address
  input  logic                     i_axi_arvalid,
  output logic                     o_axi_arready,
  input  logic [AXI_ID_W-1:0]      i_axi_arid,
  input  logic [AXI_ADDR_W-1:0]    i_axi_araddr,
  input  logic [AXI_LEN_W-1:0]     i_axi_arlen,
  input  logic [2:0]               i_axi_arsize,
  input  logic [1:0]               i_axi_arburst,
  input  logic                     i_axi_arlock,
  input  logic [3:0]               i_axi_arcache,
  input  logic [2:0]               i_axi_arprot,
  input  logic [3:0]               i_axi_arqos,
  input  logic [3:0]               i_axi_arregion,
  input  logic [AXI_USER_W-1:0]    i_axi_aruser,

  // AXI4 read data
  output logic                     o_axi_rvalid,
  input  logic                     i_axi_rready,
  output logic [AXI_ID_W-1:0]      o_axi_rid,
  output logic [AXI_DATA_W-1:0]    o_axi_rdata,
  output logic [1:0]               o_axi_rresp,
  output logic                     o_axi_rlast,

  // APB4
  input  logic                     i_apb_psel,
  input  logic                     i_apb_penable,
  input  logic                     i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]    i_apb_paddr,
  input  logic [APB_DATA_W-1:0]    i_apb_pwdata,
  input  logic [3:0]               i_apb_pstrb,
  input  logic [2:0]               i_apb_pprot,
  output logic                     o_apb_pready,
  output logic [APB_DATA_W-1:0]    o_apb_prdata,
  output logic                     o_apb_pslverr,

  // Command slot 0 (column commands)
  output logic                     o_cmd0_valid,
  output logic [3:0]               o_cmd0_type,
  output logic [RANK_W-1:0]        o_cmd0_rank,
  output logic [BG_W-1:0]          o_cmd0_bg,
  output logic [BA_W-1:0]          o_cmd0_ba,
  output logic [ROW_W-1:0]         o_cmd0_row,
  output logic [COL_W-1:0]         o_cmd0_col,
  output logic [PHASE_W-1:0]       o_cmd0_phase,
  output logic                     o_cmd0_trace_valid,
  output logic [DOMAIN_W-1:0]      o_cmd0_trace_domain,

  // Command slot 1 (row and maintenance commands)
  output logic                     o_cmd1_valid,
  output logic [3:0]               o_cmd1_type,
  output logic [RANK_W-1:0]        o_cmd1_rank,
  output logic [BG_W-1:0]          o_cmd1_bg,
  output logic [BA_W-1:0]          o_cmd1_ba,
  output logic [ROW_W-1:0]         o_cmd1_row,
  output logic [COL_W-1:0]         o_cmd1_col,
  output logic [PHASE_W-1:0]       o_cmd1_phase,
  output logic                     o_cmd1_trace_valid,
  output logic [DOMAIN_W-1:0]      o_cmd1_trace_domain,

  // DFI-style data
  output logic                     o_dfi_wrdata_en,
  output logic [AXI_DATA_W-1:0]    o_dfi_wrdata,
  output logic [AXI_STRB_W-1:0]    o_dfi_wrdata_mask,
  output logic                     o_dfi_rddata_en,
  input  logic                     i_dfi_rddata_valid,
  input  logic [AXI_DATA_W-1:0]    i_dfi_rddata,

  // ALERT_n, asynchronous
  input  logic                     i_alert_n,

  // Domain status
  output logic [NUM_DOMAINS-1:0]   o_rd_domain_full,
  output logic [NUM_DOMAINS-1:0]   o_wr_domain_full
);

  // ===========================================================================
  // Configuration
  // ===========================================================================
  timing_cfg_t timing;
  ctrl_cfg_t   ctrl;
  dom_cfg_t    dom_cfg [NUM_DOMAINS];

  // ===========================================================================
  // Front end to queues
  // ===========================================================================
  logic                    rd_enq_valid;
  logic [BLOCK_ADDR_W-1:0] rd_enq_addr;
  domain_t                 rd_enq_domain;
  logic                    rd_enq_err;
  logic                    rd_enq_ready;
  logic [RQ_IDX_W-1:0]     rd_enq_entry;
  logic [NUM_DOMAINS-1:0]  rd_dom_room;

  logic                    wr_enq_valid;
  logic [BLOCK_ADDR_W-1:0] wr_enq_addr;
  domain_t                 wr_enq_domain;
  logic                    wr_enq_exempt;
  logic                    wr_exempt_clear;
  logic                    wr_enq_ready;
  logic [WQ_IDX_W-1:0]     wr_enq_entry;

  logic                    rd_free_valid;
  logic [RQ_IDX_W-1:0]     rd_free_entry;

  // ===========================================================================
  // Queue state
  // ===========================================================================
  entry_t                  rq_entry [RQ_DEPTH];
  entry_t                  wq_entry [WQ_DEPTH];
  logic [RQ_DEPTH-1:0]     rq_older [RQ_DEPTH];
  logic [WQ_DEPTH-1:0]     wq_older [WQ_DEPTH];
  logic [RQ_CNT_W-1:0]     rq_count;
  logic [WQ_CNT_W-1:0]     wq_count;
  logic [NUM_DOMAINS-1:0]  wr_dom_at_cap;
  logic [NUM_RANKS-1:0]    rank_pending;

  // ===========================================================================
  // Timing, scheduling and issue
  // ===========================================================================
  bank_ready_t             bank_ready;
  rank_ready_t             rank_ready;
  logic [NUM_BANKS-1:0]    bank_open;

  col_grant_t              col_grant;
  row_grant_t              row_grant;
  logic                    write_mode;

  issued_t                 issued0;
  issued_t                 issued1;
  slot_t                   cmd0;
  slot_t                   cmd1;

  // ===========================================================================
  // Data buffers
  // ===========================================================================
  logic                    wdb_rd_valid;
  logic [WQ_IDX_W-1:0]     wdb_rd_entry;
  logic [AXI_DATA_W-1:0]   wdb_rd_data;
  logic [AXI_STRB_W-1:0]   wdb_rd_mask;

  logic                    rdb_wr_valid;
  logic [RQ_IDX_W-1:0]     rdb_wr_entry;
  logic [AXI_DATA_W-1:0]   rdb_wr_data;

  logic                    wr_free_valid;
  logic [WQ_IDX_W-1:0]     wr_free_entry;
  domain_t                 wr_free_domain;
  logic                    rd_unexpected;

  // ===========================================================================
  // Maintenance, PRAC and budgets
  // ===========================================================================
  slot_t                   maint_cmd;
  logic                    maint_reserve;
  logic [NUM_RANKS-1:0]    maint_act_block;
  logic [NUM_RANKS-1:0]    maint_col_block;
  logic [NUM_BANKS-1:0]    maint_bank_block;
  logic                    interval_start;
  logic [NUM_RANKS-1:0]    rfm_busy;
  logic [NUM_RANKS-1:0]    rfm_demand_busy;
  logic                    prd_late;

  logic                    act_stop;
  logic [NUM_RANKS-1:0]    rfm_req;
  logic [NUM_RANKS-1:0]    prd_quiet;
  logic [NUM_RANKS-1:0]    prd_slot;
  logic                    episode_active;

  logic [NUM_DOMAINS*NUM_BANKS-1:0] at_budget;
  logic                    throttle_set_valid;
  domain_t                 throttle_set_domain;
  bank_idx_t               throttle_set_bank;
  logic [NUM_DOMAINS-1:0]  dom_at_budget;
  logic [NUM_BANKS-1:0]    act_lag;

  logic [NUM_DOMAINS*NUM_BANKS-1:0] at_quota;
  logic                    quota_set_valid;
  domain_t                 quota_set_domain;
  bank_idx_t               quota_set_bank;
  logic [NUM_RANKS-1:0]    quota_clear;
  logic [NUM_RANKS*NUM_DOMAINS-1:0] off_phase;
  logic                    evt_quota_over;

  // Accounting events
  logic [NUM_DOMAINS-1:0]  evt_alert;
  logic                    evt_stall_valid;
  domain_t                 evt_stall_domain;
  logic                    evt_rfm_valid;
  domain_t                 evt_rfm_domain;
  logic                    evt_episode;
  logic                    evt_prd_rfm;
  logic                    evt_alert_periodic;

  // ===========================================================================
  // Units
  // ===========================================================================
  hz_axi_front u_axi_front (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_axi_awvalid      (i_axi_awvalid),
    .o_axi_awready      (o_axi_awready),
    .i_axi_awid         (i_axi_awid),
    .i_axi_awaddr       (i_axi_awaddr),
    .i_axi_awlen        (i_axi_awlen),
    .i_axi_awsize       (i_axi_awsize),
    .i_axi_awburst      (i_axi_awburst),
    .i_axi_awlock       (i_axi_awlock),
    .i_axi_awuser       (i_axi_awuser),
    .i_axi_wvalid       (i_axi_wvalid),
    .o_axi_wready       (o_axi_wready),
    .i_axi_wdata        (i_axi_wdata),
    .i_axi_wstrb        (i_axi_wstrb),
    .i_axi_wlast        (i_axi_wlast),
    .o_axi_bvalid       (o_axi_bvalid),
    .i_axi_bready       (i_axi_bready),
    .o_axi_bid          (o_axi_bid),
    .o_axi_bresp        (o_axi_bresp),
    .i_axi_arvalid      (i_axi_arvalid),
    .o_axi_arready      (o_axi_arready),
    .i_axi_arid         (i_axi_arid),
    .i_axi_araddr       (i_axi_araddr),
    .i_axi_arlen        (i_axi_arlen),
    .i_axi_arsize       (i_axi_arsize),
    .i_axi_arburst      (i_axi_arburst),
    .i_axi_arlock       (i_axi_arlock),
    .i_axi_aruser       (i_axi_aruser),
    .o_axi_rvalid       (o_axi_rvalid),
    .i_axi_rready       (i_axi_rready),
    .o_axi_rid          (o_axi_rid),
    .o_axi_rdata        (o_axi_rdata),
    .o_axi_rresp        (o_axi_rresp),
    .o_axi_rlast        (o_axi_rlast),
    .o_rd_domain_full   (o_rd_domain_full),
    .o_wr_domain_full   (o_wr_domain_full),
    .i_ctrl             (ctrl),
    .i_dom_cfg          (dom_cfg),
    .i_dom_at_budget    (dom_at_budget),
    .i_at_quota         (at_quota),
    .i_off_phase        (off_phase),
    .i_quota_clear      (quota_clear),
    .o_rd_enq_valid     (rd_enq_valid),
    .o_rd_enq_addr      (rd_enq_addr),
    .o_rd_enq_domain    (rd_enq_domain),
    .o_rd_enq_err       (rd_enq_err),
    .i_rd_enq_ready     (rd_enq_ready),
    .i_rd_enq_entry     (rd_enq_entry),
    .i_rd_dom_room      (rd_dom_room),
    .o_wr_enq_valid     (wr_enq_valid),
    .o_wr_enq_addr      (wr_enq_addr),
    .o_wr_enq_domain    (wr_enq_domain),
    .o_wr_enq_exempt    (wr_enq_exempt),
    .o_wr_exempt_clear  (wr_exempt_clear),
    .i_wr_enq_ready     (wr_enq_ready),
    .i_wr_enq_entry     (wr_enq_entry),
    .o_rd_free_valid    (rd_free_valid),
    .o_rd_free_entry    (rd_free_entry),
    .i_rdb_wr_valid     (rdb_wr_valid),
    .i_rdb_wr_entry     (rdb_wr_entry),
    .i_rdb_wr_data      (rdb_wr_data),
    .i_wdb_rd_valid     (wdb_rd_valid),
    .i_wdb_rd_entry     (wdb_rd_entry),
    .o_wdb_rd_data      (wdb_rd_data),
    .o_wdb_rd_mask      (wdb_rd_mask),
    .i_wr_free_valid    (wr_free_valid),
    .i_wr_free_domain   (wr_free_domain)
  );

  hz_req_queue u_req_queue (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_dom_cfg             (dom_cfg),
    .i_rd_enq_valid        (rd_enq_valid),
    .i_rd_enq_addr         (rd_enq_addr),
    .i_rd_enq_domain       (rd_enq_domain),
    .i_rd_enq_err          (rd_enq_err),
    .o_rd_enq_ready        (rd_enq_ready),
    .o_rd_enq_entry        (rd_enq_entry),
    .o_rd_dom_room         (rd_dom_room),
    .i_wr_enq_valid        (wr_enq_valid),
    .i_wr_enq_addr         (wr_enq_addr),
    .i_wr_enq_domain       (wr_enq_domain),
    .i_wr_enq_exempt       (wr_enq_exempt),
    .i_wr_exempt_clear     (wr_exempt_clear),
    .o_wr_enq_ready        (wr_enq_ready),
    .o_wr_enq_entry        (wr_enq_entry),
    .i_rd_free_valid       (rd_free_valid),
    .i_rd_free_entry       (rd_free_entry),
    .i_wr_free_valid       (wr_free_valid),
    .i_wr_free_entry       (wr_free_entry),
    .i_issued0             (issued0),
    .i_issued1             (issued1),
    .i_at_budget           (at_budget),
    .i_throttle_set_valid  (throttle_set_valid),
    .i_throttle_set_domain (throttle_set_domain),
    .i_throttle_set_bank   (throttle_set_bank),
    .i_interval_start      (interval_start),
    .i_at_quota            (at_quota),
    .i_quota_set_valid     (quota_set_valid),
    .i_quota_set_domain    (quota_set_domain),
    .i_quota_set_bank      (quota_set_bank),
    .i_quota_clear         (quota_clear),
    .i_off_phase           (off_phase),
    .o_rq_entry            (rq_entry),
    .o_wq_entry            (wq_entry),
    .o_rq_older            (rq_older),
    .o_wq_older            (wq_older),
    .o_rq_count            (rq_count),
    .o_wq_count            (wq_count),
    .o_wr_dom_at_cap       (wr_dom_at_cap),
    .o_rank_pending        (rank_pending)
  );

  hz_bank_timing u_bank_timing (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_timing     (timing),
    .i_issued0    (issued0),
    .i_issued1    (issued1),
    .o_bank_ready (bank_ready),
    .o_rank_ready (rank_ready),
    .o_bank_open  (bank_open)
  );

  hz_sched u_sched (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ctrl           (ctrl),
    .i_dom_cfg        (dom_cfg),
    .i_timing         (timing),
    .i_rq_entry       (rq_entry),
    .i_wq_entry       (wq_entry),
    .i_rq_older       (rq_older),
    .i_wq_older       (wq_older),
    .i_rq_count       (rq_count),
    .i_wq_count       (wq_count),
    .i_wr_dom_at_cap  (wr_dom_at_cap),
    .i_bank_ready     (bank_ready),
    .i_bank_open      (bank_open),
    .i_act_stop       (act_stop),
    .i_act_block      (maint_act_block),
    .i_col_block      (maint_col_block),
    .i_bank_block     (maint_bank_block),
    .i_maint_reserve  (maint_reserve),
    .i_act_lag        (act_lag),
    .i_issued0        (issued0),
    .i_issued1        (issued1),
    .i_interval_start (interval_start),
    .o_col_grant      (col_grant),
    .o_row_grant      (row_grant),
    .o_write_mode     (write_mode)
  );

  hz_dfi_if u_dfi_if (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_timing            (timing),
    .i_col_grant         (col_grant),
    .i_row_grant         (row_grant),
    .i_maint_cmd         (maint_cmd),
    .i_rq_entry          (rq_entry),
    .i_wq_entry          (wq_entry),
    .o_cmd0              (cmd0),
    .o_cmd1              (cmd1),
    .o_issued0           (issued0),
    .o_issued1           (issued1),
    .o_wdb_rd_valid      (wdb_rd_valid),
    .o_wdb_rd_entry      (wdb_rd_entry),
    .i_wdb_rd_data       (wdb_rd_data),
    .i_wdb_rd_mask       (wdb_rd_mask),
    .o_dfi_wrdata_en     (o_dfi_wrdata_en),
    .o_dfi_wrdata        (o_dfi_wrdata),
    .o_dfi_wrdata_mask   (o_dfi_wrdata_mask),
    .o_dfi_rddata_en     (o_dfi_rddata_en),
    .i_dfi_rddata_valid  (i_dfi_rddata_valid),
    .i_dfi_rddata        (i_dfi_rddata),
    .o_rdb_wr_valid      (rdb_wr_valid),
    .o_rdb_wr_entry      (rdb_wr_entry),
    .o_rdb_wr_data       (rdb_wr_data),
    .o_wr_free_valid     (wr_free_valid),
    .o_wr_free_entry     (wr_free_entry),
    .o_wr_free_domain    (wr_free_domain),
    .o_rd_unexpected     (rd_unexpected)
  );

  hz_refresh u_refresh (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ctrl           (ctrl),
    .i_timing         (timing),
    .i_issued0        (issued0),
    .i_issued1        (issued1),
    .i_rank_ready     (rank_ready),
    .i_bank_open      (bank_open),
    .i_rank_pending   (rank_pending),
    .i_rfm_req        (rfm_req),
    .i_prd_quiet      (prd_quiet),
    .i_prd_slot       (prd_slot),
    .o_maint_reserve  (maint_reserve),
    .o_maint_cmd      (maint_cmd),
    .o_act_block      (maint_act_block),
    .o_col_block      (maint_col_block),
    .o_bank_block     (maint_bank_block),
    .o_rfm_busy       (rfm_busy),
    .o_rfm_demand_busy(rfm_demand_busy),
    .o_interval_start (interval_start),
    .o_prd_late       (prd_late)
  );

  hz_prac u_prac (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_ctrl                (ctrl),
    .i_dom_cfg             (dom_cfg),
    .i_alert_n             (i_alert_n),
    .i_issued0             (issued0),
    .i_issued1             (issued1),
    .i_interval_start      (interval_start),
    .i_rfm_busy            (rfm_busy),
    .i_rfm_demand_busy     (rfm_demand_busy),
    .o_act_stop            (act_stop),
    .o_rfm_req             (rfm_req),
    .o_prd_quiet           (prd_quiet),
    .o_prd_slot            (prd_slot),
    .o_episode_active      (episode_active),
    .o_at_budget           (at_budget),
    .o_throttle_set_valid  (throttle_set_valid),
    .o_throttle_set_domain (throttle_set_domain),
    .o_throttle_set_bank   (throttle_set_bank),
    .o_dom_at_budget       (dom_at_budget),
    .o_act_lag             (act_lag),
    .o_at_quota            (at_quota),
    .o_quota_set_valid     (quota_set_valid),
    .o_quota_set_domain    (quota_set_domain),
    .o_quota_set_bank      (quota_set_bank),
    .o_quota_clear         (quota_clear),
    .o_off_phase           (off_phase),
    .o_evt_alert           (evt_alert),
    .o_evt_stall_valid     (evt_stall_valid),
    .o_evt_stall_domain    (evt_stall_domain),
    .o_evt_rfm_valid       (evt_rfm_valid),
    .o_evt_rfm_domain      (evt_rfm_domain),
    .o_evt_episode         (evt_episode),
    .o_evt_prd_rfm         (evt_prd_rfm),
    .o_evt_alert_periodic  (evt_alert_periodic),
    .o_evt_quota_over      (evt_quota_over)
  );

  hz_csr u_csr (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_apb_psel           (i_apb_psel),
    .i_apb_penable        (i_apb_penable),
    .i_apb_pwrite         (i_apb_pwrite),
    .i_apb_paddr          (i_apb_paddr),
    .i_apb_pwdata         (i_apb_pwdata),
    .i_apb_pstrb          (i_apb_pstrb),
    .i_apb_pprot          (i_apb_pprot),
    .o_apb_pready         (o_apb_pready),
    .o_apb_prdata         (o_apb_prdata),
    .o_apb_pslverr        (o_apb_pslverr),
    .o_timing             (timing),
    .o_ctrl               (ctrl),
    .o_dom_cfg            (dom_cfg),
    .i_interval_start     (interval_start),
    .i_episode_active     (episode_active),
    .i_write_mode         (write_mode),
    .i_issued0            (issued0),
    .i_issued1            (issued1),
    .i_evt_alert          (evt_alert),
    .i_evt_stall_valid    (evt_stall_valid),
    .i_evt_stall_domain   (evt_stall_domain),
    .i_evt_rfm_valid      (evt_rfm_valid),
    .i_evt_rfm_domain     (evt_rfm_domain),
    .i_evt_episode        (evt_episode),
    .i_evt_prd_rfm        (evt_prd_rfm),
    .i_evt_alert_periodic (evt_alert_periodic),
    .i_prd_late           (prd_late),
    .i_quota_over         (evt_quota_over),
    .i_rd_unexpected      (rd_unexpected)
  );

  // ===========================================================================
  // Command slot ports
  // ===========================================================================
  assign o_cmd0_valid        = cmd0.valid;
  assign o_cmd0_type         = cmd0.cmd;
  assign o_cmd0_rank         = cmd0.rank;
  assign o_cmd0_bg           = cmd0.bg;
  assign o_cmd0_ba           = cmd0.ba;
  assign o_cmd0_row          = cmd0.row;
  assign o_cmd0_col          = cmd0.col;
  assign o_cmd0_phase        = cmd0.phase;
  assign o_cmd0_trace_valid  = cmd0.trace.valid;
  assign o_cmd0_trace_domain = cmd0.trace.domain;

  assign o_cmd1_valid        = cmd1.valid;
  assign o_cmd1_type         = cmd1.cmd;
  assign o_cmd1_rank         = cmd1.rank;
  assign o_cmd1_bg           = cmd1.bg;
  assign o_cmd1_ba           = cmd1.ba;
  assign o_cmd1_row          = cmd1.row;
  assign o_cmd1_col          = cmd1.col;
  assign o_cmd1_phase        = cmd1.phase;
  assign o_cmd1_trace_valid  = cmd1.trace.valid;
  assign o_cmd1_trace_domain = cmd1.trace.domain;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int ID_COUNT = 2 ** AXI_ID_W;
  localparam int AR_TRACK_W = 8;
  localparam int AR_TRACK = 2 ** AR_TRACK_W;
  localparam int AW_SLOTS = 8;
  localparam int AW_TRACK_W = 4;
  localparam int AW_TRACK = 2 ** AW_TRACK_W;
  localparam int BEAT_CNT_W = 32;
  localparam logic [AXI_ADDR_W:0] MEM_BYTES = (AXI_ADDR_W + 1)'(1'b1) << MEM_ADDR_W;
  localparam int MAP_DOMAINS = 2 ** AXI_USER_W;

  // Response of a burst as the error table gives it
  function automatic logic [1:0] burst_response(logic [AXI_ADDR_W-1:0] addr,
                                                logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                                logic [1:0] burst, logic domain_enable);
    logic [AXI_ADDR_W:0] size_mask;
    logic [AXI_ADDR_W:0] last_beat;
    logic                wrap_len_ok;
    logic                decode_error;
    logic                slave_error;

    size_mask = ((AXI_ADDR_W + 1)'(1'b1) << size) - 1'b1;
    last_beat = ({1'b0, addr} & ~size_mask) + ((AXI_ADDR_W + 1)'(len) << size);
    wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    decode_error = (addr[AXI_ADDR_W-1:MEM_ADDR_W] != '0) ||
                   ((burst == BURST_INCR) && (last_beat >= MEM_BYTES));
    slave_error = !domain_enable || (burst == 2'b11) || (size > 3'd6) ||
                  ((burst == BURST_WRAP) && !wrap_len_ok);
    if (decode_error) begin
      return RESP_DECERR;
    end else if (slave_error) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // Register map of the interface specification. It has blocks for 16
  // domains in every build, and a build with fewer answers the upper blocks
  // as the lower ones.
  function automatic logic apb_listed(logic [APB_ADDR_W-1:2] addr);
    int word;
    word = int'({addr, 2'b00});
    if ((word <= int'(REG_PRD_ROT)) || (word == int'(REG_ID))) begin
      return 1'b1;
    end else if ((word >= int'(REG_TIMING_BASE)) &&
                 (word < int'(REG_TIMING_BASE) + 4 * NUM_TIMING_REGS)) begin
      return 1'b1;
    end else if ((word >= int'(REG_DOM_BASE)) &&
                 (word < int'(REG_DOM_BASE) + int'(REG_DOM_STRIDE) * MAP_DOMAINS)) begin
      return (word % int'(REG_DOM_STRIDE)) <= 32'sh10;
    end else if ((word >= int'(REG_CNT_BASE)) &&
                 (word < int'(REG_CNT_BASE) + int'(REG_CNT_STRIDE) * MAP_DOMAINS)) begin
      return (word % int'(REG_CNT_STRIDE)) < 32'sh28;
    end
    return (word >= int'(REG_GCNT_BASE)) && (word < int'(REG_GCNT_BASE) + 32'sh18);
  endfunction

  function automatic logic apb_cfg(logic [APB_ADDR_W-1:2] addr);
    int word;
    word = int'({addr, 2'b00});
    return ((word >= int'(REG_SCHED)) && (word <= int'(REG_PRD_CFG))) ||
           ((word >= int'(REG_TIMING_BASE)) &&
            (word < int'(REG_TIMING_BASE) + 4 * NUM_TIMING_REGS));
  endfunction

  // Handshakes
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic apb_done;

  assign ar_take  = i_axi_arvalid && o_axi_arready;
  assign r_take   = o_axi_rvalid && i_axi_rready;
  assign aw_take  = i_axi_awvalid && o_axi_awready;
  assign w_take   = i_axi_wvalid && o_axi_wready;
  assign b_take   = o_axi_bvalid && i_axi_bready;
  assign apb_done = i_apb_psel && i_apb_penable && o_apb_pready;

  // Reset and known outputs
  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axi_awready && !o_axi_wready && !o_axi_arready && !o_apb_pready &&
                   !o_cmd0_valid && !o_cmd1_valid);
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
    {
      o_axi_awready,
      o_axi_wready,
      o_axi_bvalid,
      o_axi_arready,
      o_axi_rvalid,
      o_apb_pready,
      o_cmd0_valid,
      o_cmd1_valid,
      o_dfi_wrdata_en,
      o_dfi_rddata_en,
      o_rd_domain_full,
      o_wr_domain_full
    }
  ));

  // R and B held until taken
  logic [AXI_ID_W+AXI_DATA_W+2:0] r_payload;
  logic [AXI_ID_W+AXI_DATA_W+2:0] r_payload_r;
  logic [           AXI_ID_W+1:0] b_payload;
  logic [           AXI_ID_W+1:0] b_payload_r;

  assign r_payload = {o_axi_rid, o_axi_rdata, o_axi_rresp, o_axi_rlast};
  assign b_payload = {o_axi_bid, o_axi_bresp};

  always_ff @(posedge i_clk) begin
    r_payload_r <= r_payload;
    b_payload_r <= b_payload;
  end

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_rvalid && !i_axi_rready |=> o_axi_rvalid && (r_payload == r_payload_r));
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_bvalid && !i_axi_bready |=> o_axi_bvalid && (b_payload == b_payload_r));

  // Read bursts open per ID, in acceptance order
  logic [AXI_LEN_W-1:0] ar_len_r [ID_COUNT] [AR_TRACK];
  logic [          1:0] ar_resp_r[ID_COUNT] [AR_TRACK];
  logic [ AR_TRACK_W:0] ar_head_r[ID_COUNT];
  logic [ AR_TRACK_W:0] ar_tail_r[ID_COUNT];
  logic [AXI_LEN_W-1:0] r_beat_r [ID_COUNT];
  logic [          1:0] ar_resp;
  logic [ AR_TRACK_W:0] ar_open;
  logic [ AR_TRACK_W:0] r_head;
  logic                 r_open;
  logic                 r_last;
  logic [          1:0] r_resp;

  assign ar_resp = burst_response(
    i_axi_araddr,
    i_axi_arlen,
    i_axi_arsize,
    i_axi_arburst,
    dom_cfg[i_axi_aruser[DOMAIN_W-1:0]].enable
  );
  assign ar_open = ar_tail_r[i_axi_arid] - ar_head_r[i_axi_arid];
  assign r_head = ar_head_r[o_axi_rid];
  assign r_open = (ar_tail_r[o_axi_rid] != r_head);
  assign r_last = (r_beat_r[o_axi_rid] == ar_len_r[o_axi_rid][r_head[AR_TRACK_W-1:0]]);
  assign r_resp = ar_resp_r[o_axi_rid][r_head[AR_TRACK_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < ID_COUNT; id++) begin
        ar_head_r[id] <= '0;
        ar_tail_r[id] <= '0;
        r_beat_r[id]  <= '0;
      end
    end else begin
      if (ar_take) begin
        ar_len_r[i_axi_arid][ar_tail_r[i_axi_arid][AR_TRACK_W-1:0]] <= i_axi_arlen;
        ar_resp_r[i_axi_arid][ar_tail_r[i_axi_arid][AR_TRACK_W-1:0]] <= ar_resp;
        ar_tail_r[i_axi_arid] <= ar_tail_r[i_axi_arid] + 1'b1;
      end
      if (r_take && r_open) begin
        if (r_last) begin
          ar_head_r[o_axi_rid] <= r_head + 1'b1;
          r_beat_r[o_axi_rid]  <= '0;
        end else begin
          r_beat_r[o_axi_rid] <= r_beat_r[o_axi_rid] + 1'b1;
        end
      end
    end
  end

  a_ar_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_take |-> (int'(ar_open) < AR_TRACK));
  a_r_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_rvalid |-> r_open);
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_rvalid && r_open |-> (o_axi_rlast == r_last));
  a_r_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_rvalid && r_open |-> (o_axi_rresp == r_resp));

  // An AR is taken when its domain's full bit was clear two cycles before
  logic [NUM_DOMAINS-1:0] rd_full_r     [1:2];
  logic                   rst_n_past_r  [1:2];
  logic                   ctrl_enable_r;

  always_ff @(posedge i_clk) begin
    rd_full_r[1]    <= o_rd_domain_full;
    rd_full_r[2]    <= rd_full_r[1];
    rst_n_past_r[1] <= i_rst_n;
    rst_n_past_r[2] <= rst_n_past_r[1];
    ctrl_enable_r   <= ctrl.enable;
  end

  a_ar_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_arvalid && rst_n_past_r[1] && rst_n_past_r[2] &&
      !rd_full_r[2][i_axi_aruser[DOMAIN_W-1:0]] |-> o_axi_arready);

  // Write bursts in AW order, with the W beats that each one takes
  logic [  AXI_ID_W-1:0] aw_id_r    [AW_TRACK];
  logic [           1:0] aw_resp_r  [AW_TRACK];
  logic [BEAT_CNT_W-1:0] aw_w_end_r [AW_TRACK];
  logic [  AW_TRACK_W:0] aw_head_r;
  logic [  AW_TRACK_W:0] aw_tail_r;
  logic [  AW_TRACK_W:0] aw_open;
  logic [BEAT_CNT_W-1:0] aw_beats_r;
  logic [BEAT_CNT_W-1:0] aw_beats;
  logic [BEAT_CNT_W-1:0] w_beats_r;
  logic [           1:0] aw_resp;
  logic [AW_TRACK_W-1:0] b_slot;

  assign aw_resp = burst_response(
    i_axi_awaddr,
    i_axi_awlen,
    i_axi_awsize,
    i_axi_awburst,
    dom_cfg[i_axi_awuser[DOMAIN_W-1:0]].enable
  );
  assign aw_open = aw_tail_r - aw_head_r;
  assign aw_beats = aw_beats_r + BEAT_CNT_W'(i_axi_awlen) + 1'b1;
  assign b_slot = aw_head_r[AW_TRACK_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r  <= '0;
      aw_tail_r  <= '0;
      aw_beats_r <= '0;
      w_beats_r  <= '0;
    end else begin
      if (aw_take) begin
        aw_id_r[aw_tail_r[AW_TRACK_W-1:0]]    <= i_axi_awid;
        aw_resp_r[aw_tail_r[AW_TRACK_W-1:0]]  <= aw_resp;
        aw_w_end_r[aw_tail_r[AW_TRACK_W-1:0]] <= aw_beats;
        aw_tail_r                             <= aw_tail_r + 1'b1;
        aw_beats_r                            <= aw_beats;
      end
      if (w_take) begin
        w_beats_r <= w_beats_r + 1'b1;
      end
      if (b_take && (aw_open != '0)) begin
        aw_head_r <= aw_head_r + 1'b1;
      end
    end
  end

  a_aw_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(aw_open) <= AW_SLOTS);
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take |-> (w_beats_r < (aw_take ? aw_beats : aw_beats_r)));
  a_b_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_bvalid |-> (aw_open != '0));
  a_b_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_bvalid && (aw_open != '0) |-> (o_axi_bid == aw_id_r[b_slot]));
  a_b_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_bvalid && (aw_open != '0) |-> (o_axi_bresp == aw_resp_r[b_slot]));
  a_b_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_bvalid && (aw_open != '0) |-> (w_beats_r >= aw_w_end_r[b_slot]));

  // APB wait state and error response
  logic apb_addr_listed;
  logic apb_addr_cfg;
  logic apb_error;

  assign apb_addr_listed = apb_listed(i_apb_paddr[APB_ADDR_W-1:2]);
  assign apb_addr_cfg    = apb_cfg(i_apb_paddr[APB_ADDR_W-1:2]);
  assign apb_error       = !apb_addr_listed || (i_apb_pwrite && apb_addr_cfg && ctrl_enable_r);

  a_apb_wait_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && !o_apb_pready |-> !rst_n_past_r[1]);
  a_apb_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && !o_apb_pready |=> o_apb_pready);
  a_apb_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_done |-> (o_apb_pslverr == apb_error));

  // Command slots
  logic slot0_column;
  logic slot1_row;
  logic slot1_rank_wide;
  logic slot1_bank_set;
  logic slot1_one_bank;
  logic slot1_unused_zero;
  logic slots_collide;

  assign slot0_column = (o_cmd0_type == CMD_RD) || (o_cmd0_type == CMD_RDA) ||
                        (o_cmd0_type == CMD_WR) || (o_cmd0_type == CMD_WRA);
  assign slot1_rank_wide = (o_cmd1_type == CMD_PREA) || (o_cmd1_type == CMD_REFAB) ||
                           (o_cmd1_type == CMD_RFMAB);
  assign slot1_bank_set = (o_cmd1_type == CMD_PRESB) || (o_cmd1_type == CMD_REFSB);
  assign slot1_one_bank = (o_cmd1_type == CMD_ACT) || (o_cmd1_type == CMD_PRE);
  assign slot1_row = slot1_rank_wide || slot1_bank_set || slot1_one_bank;

  always_comb begin
    slot1_unused_zero = (o_cmd1_col == '0);
    if (o_cmd1_type != CMD_ACT) begin
      slot1_unused_zero = slot1_unused_zero && (o_cmd1_row == '0);
    end
    if (slot1_rank_wide || slot1_bank_set) begin
      slot1_unused_zero = slot1_unused_zero && (o_cmd1_bg == '0);
    end
    if (slot1_rank_wide) begin
      slot1_unused_zero = slot1_unused_zero && (o_cmd1_ba == '0);
    end
  end

  always_comb begin
    slots_collide = 1'b0;
    if (o_cmd0_rank == o_cmd1_rank) begin
      if (slot1_rank_wide) begin
        slots_collide = 1'b1;
      end else if (slot1_bank_set) begin
        slots_collide = (o_cmd0_ba == o_cmd1_ba);
      end else begin
        slots_collide = (o_cmd0_ba == o_cmd1_ba) && (o_cmd0_bg == o_cmd1_bg);
      end
    end
  end

  a_slot0_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd0_valid |-> slot0_column && (o_cmd0_phase == COL_PHASE) && (o_cmd0_row == '0) &&
                       (o_cmd0_col[COL_W-COL_BURST_W-1:0] == '0) && o_cmd0_trace_valid);
  a_slot1_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd1_valid |-> slot1_row && (o_cmd1_phase == ROW_PHASE) && slot1_unused_zero &&
                       (o_cmd1_trace_valid == slot1_one_bank));
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd0_valid && o_cmd1_valid |-> !slots_collide);
  a_slot0_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_cmd0_valid |-> ({o_cmd0_type, o_cmd0_rank, o_cmd0_bg, o_cmd0_ba, o_cmd0_row, o_cmd0_col,
                          o_cmd0_phase, o_cmd0_trace_valid, o_cmd0_trace_domain} == '0));
  a_slot1_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_cmd1_valid |-> ({o_cmd1_type, o_cmd1_rank, o_cmd1_bg, o_cmd1_ba, o_cmd1_row, o_cmd1_col,
                          o_cmd1_phase, o_cmd1_trace_valid, o_cmd1_trace_domain} == '0));
  a_slots_empty_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n ##1 !i_rst_n |->
      ({o_cmd0_type, o_cmd0_rank, o_cmd0_bg, o_cmd0_ba, o_cmd0_row, o_cmd0_col, o_cmd0_phase,
        o_cmd0_trace_valid, o_cmd0_trace_domain, o_cmd1_type, o_cmd1_rank, o_cmd1_bg, o_cmd1_ba,
        o_cmd1_row, o_cmd1_col, o_cmd1_phase, o_cmd1_trace_valid, o_cmd1_trace_domain} == '0));
`endif

endmodule
