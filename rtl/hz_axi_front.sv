// =============================================================================
// hz_axi_front.sv : AXI4 slave, burst split, data buffers, responses
// =============================================================================

module hz_axi_front
  import hz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 slave
    input  logic                  i_axi_awvalid,
    output logic                  o_axi_awready,
    input  logic [  AXI_ID_W-1:0] i_axi_awid,
    input  logic [AXI_ADDR_W-1:0] i_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_axi_awlen,
    input  logic [           2:0] i_axi_awsize,
    input  logic [           1:0] i_axi_awburst,
    input  logic                  i_axi_awlock,
    input  logic [AXI_USER_W-1:0] i_axi_awuser,
    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    input  logic [AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [AXI_STRB_W-1:0] i_axi_wstrb,
    input  logic                  i_axi_wlast,
    output logic                  o_axi_bvalid,
    input  logic                  i_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_bid,
    output logic [           1:0] o_axi_bresp,
    input  logic                  i_axi_arvalid,
    output logic                  o_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_arid,
    input  logic [AXI_ADDR_W-1:0] i_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] i_axi_arlen,
    input  logic [           2:0] i_axi_arsize,
    input  logic [           1:0] i_axi_arburst,
    input  logic                  i_axi_arlock,
    input  logic [AXI_USER_W-1:0] i_axi_aruser,
    output logic                  o_axi_rvalid,
    input  logic                  i_axi_rready,
    output logic [  AXI_ID_W-1:0] o_axi_rid,
    output logic [AXI_DATA_W-1:0] o_axi_rdata,
    output logic [           1:0] o_axi_rresp,
    output logic                  o_axi_rlast,

    // Domain status
    output logic [NUM_DOMAINS-1:0] o_rd_domain_full,
    output logic [NUM_DOMAINS-1:0] o_wr_domain_full,

    // Configuration
    input ctrl_cfg_t                             i_ctrl,
    input dom_cfg_t                              i_dom_cfg      [NUM_DOMAINS],
    input logic      [          NUM_DOMAINS-1:0] i_dom_at_budget,
    input logic      [NUM_DOMAINS*NUM_BANKS-1:0] i_at_quota,
    input logic      [NUM_RANKS*NUM_DOMAINS-1:0] i_off_phase,
    input logic      [            NUM_RANKS-1:0] i_quota_clear,

    // Read enqueue
    output logic                       o_rd_enq_valid,
    output logic    [BLOCK_ADDR_W-1:0] o_rd_enq_addr,
    output domain_t                    o_rd_enq_domain,
    output logic                       o_rd_enq_err,
    input  logic                       i_rd_enq_ready,
    input  logic    [    RQ_IDX_W-1:0] i_rd_enq_entry,
    input  logic    [ NUM_DOMAINS-1:0] i_rd_dom_room,

    // Write enqueue
    output logic                       o_wr_enq_valid,
    output logic    [BLOCK_ADDR_W-1:0] o_wr_enq_addr,
    output domain_t                    o_wr_enq_domain,
    output logic                       o_wr_enq_exempt,
    output logic                       o_wr_exempt_clear,
    input  logic                       i_wr_enq_ready,
    input  logic    [    WQ_IDX_W-1:0] i_wr_enq_entry,

    // Read entry release
    output logic                o_rd_free_valid,
    output logic [RQ_IDX_W-1:0] o_rd_free_entry,

    // Read data buffer write
    input logic                  i_rdb_wr_valid,
    input logic [  RQ_IDX_W-1:0] i_rdb_wr_entry,
    input logic [AXI_DATA_W-1:0] i_rdb_wr_data,

    // Write data buffer read
    input  logic                  i_wdb_rd_valid,
    input  logic [  WQ_IDX_W-1:0] i_wdb_rd_entry,
    output logic [AXI_DATA_W-1:0] o_wdb_rd_data,
    output logic [AXI_STRB_W-1:0] o_wdb_rd_mask,

    // Write entry release
    input logic    i_wr_free_valid,
    input domain_t i_wr_free_domain
);

  // ===========================================================================
  // Configuration fields
  // ===========================================================================
  logic [NUM_DOMAINS-1:0]               dom_enable;
  logic [NUM_DOMAINS-1:0][WQ_CNT_W-1:0] dom_wr_cap;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_enable[d] = i_dom_cfg[d].enable;
      dom_wr_cap[d] = i_dom_cfg[d].wr_cap;
    end
  end

  // Exclusive accesses are plain accesses, and OKAY tells the master the
  // exclusive failed. Read and write caps of the queue and the other fields
  // belong to other units.
  logic unused_cfg;
  always_comb begin
    unused_cfg = i_axi_awlock ^ i_axi_arlock ^ i_axi_wlast ^ (^i_ctrl);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      unused_cfg = unused_cfg ^ (^i_dom_cfg[d]);
    end
  end

  // ===========================================================================
  // Read path
  // ===========================================================================
  logic [AXI_ID_W-1:0] rd_enq_id;
  logic [         1:0] rd_enq_resp;
  logic                rd_enq_last;

  hz_axi_front_rd_split u_rd_split (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axi_arvalid   (i_axi_arvalid),
      .o_axi_arready   (o_axi_arready),
      .i_axi_arid      (i_axi_arid),
      .i_axi_araddr    (i_axi_araddr),
      .i_axi_arlen     (i_axi_arlen),
      .i_axi_arsize    (i_axi_arsize),
      .i_axi_arburst   (i_axi_arburst),
      .i_axi_aruser    (i_axi_aruser),
      .i_dom_enable    (dom_enable),
      .i_rd_dom_room   (i_rd_dom_room),
      .o_rd_domain_full(o_rd_domain_full),
      .i_rd_enq_ready  (i_rd_enq_ready),
      .o_enq_valid     (o_rd_enq_valid),
      .o_enq_addr      (o_rd_enq_addr),
      .o_enq_domain    (o_rd_enq_domain),
      .o_enq_id        (rd_enq_id),
      .o_enq_resp      (rd_enq_resp),
      .o_enq_last      (rd_enq_last)
  );

  assign o_rd_enq_err = (rd_enq_resp != RESP_OKAY);

  hz_axi_front_rd_resp u_rd_resp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enq_valid    (o_rd_enq_valid),
      .i_enq_entry    (i_rd_enq_entry),
      .i_enq_id       (rd_enq_id),
      .i_enq_resp     (rd_enq_resp),
      .i_enq_last     (rd_enq_last),
      .i_rdb_wr_valid (i_rdb_wr_valid),
      .i_rdb_wr_entry (i_rdb_wr_entry),
      .i_rdb_wr_data  (i_rdb_wr_data),
      .o_axi_rvalid   (o_axi_rvalid),
      .i_axi_rready   (i_axi_rready),
      .o_axi_rid      (o_axi_rid),
      .o_axi_rdata    (o_axi_rdata),
      .o_axi_rresp    (o_axi_rresp),
      .o_axi_rlast    (o_axi_rlast),
      .o_rd_free_valid(o_rd_free_valid),
      .o_rd_free_entry(o_rd_free_entry)
  );

  // ===========================================================================
  // Write path
  // ===========================================================================
  hz_axi_front_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axi_awvalid    (i_axi_awvalid),
      .o_axi_awready    (o_axi_awready),
      .i_axi_awid       (i_axi_awid),
      .i_axi_awaddr     (i_axi_awaddr),
      .i_axi_awlen      (i_axi_awlen),
      .i_axi_awsize     (i_axi_awsize),
      .i_axi_awburst    (i_axi_awburst),
      .i_axi_awuser     (i_axi_awuser),
      .i_axi_wvalid     (i_axi_wvalid),
      .o_axi_wready     (o_axi_wready),
      .i_axi_wdata      (i_axi_wdata),
      .i_axi_wstrb      (i_axi_wstrb),
      .o_axi_bvalid     (o_axi_bvalid),
      .i_axi_bready     (i_axi_bready),
      .o_axi_bid        (o_axi_bid),
      .o_axi_bresp      (o_axi_bresp),
      .i_dom_enable     (dom_enable),
      .i_dom_wr_cap     (dom_wr_cap),
      .i_dom_at_budget  (i_dom_at_budget),
      .i_at_quota       (i_at_quota),
      .i_off_phase      (i_off_phase),
      .i_quota_clear    (i_quota_clear),
      .i_enable         (i_ctrl.enable),
      .i_periodic       (i_ctrl.periodic),
      .i_prd_period     (i_ctrl.prd_period),
      .i_prd_quiet      (i_ctrl.prd_quiet),
      .i_wr_full_margin (i_ctrl.wr_full_margin),
      .o_wr_domain_full (o_wr_domain_full),
      .o_wr_enq_valid   (o_wr_enq_valid),
      .o_wr_enq_addr    (o_wr_enq_addr),
      .o_wr_enq_domain  (o_wr_enq_domain),
      .o_wr_enq_exempt  (o_wr_enq_exempt),
      .o_wr_exempt_clear(o_wr_exempt_clear),
      .i_wr_enq_ready   (i_wr_enq_ready),
      .i_wr_enq_entry   (i_wr_enq_entry),
      .i_wdb_rd_valid   (i_wdb_rd_valid),
      .i_wdb_rd_entry   (i_wdb_rd_entry),
      .o_wdb_rd_data    (o_wdb_rd_data),
      .o_wdb_rd_mask    (o_wdb_rd_mask),
      .i_wr_free_valid  (i_wr_free_valid),
      .i_wr_free_domain (i_wr_free_domain)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_reset_transfer :
  assert property (@(posedge i_clk)
                                         !i_rst_n |-> !o_axi_arready && !o_axi_awready &&
                                         !o_axi_wready && !o_axi_rvalid && !o_axi_bvalid);
  a_rd_enq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_enq_valid |-> i_rd_enq_ready);
  a_rd_enq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   o_rd_enq_valid |-> i_rd_dom_room[o_rd_enq_domain]);
  a_wr_enq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_enq_valid |-> i_wr_enq_ready);
  a_rd_free_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_rd_free_valid, o_rd_enq_valid, o_wr_enq_valid}
  ));
`endif

endmodule
