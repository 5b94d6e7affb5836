// =============================================================================
// hz_axi_front_wr.sv : AW reservation, W enqueue, write data buffer, B
// =============================================================================

module hz_axi_front_wr
  import hz_pkg::*;
  import hz_axi_front_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AW, W and B channels
    input  logic                  i_axi_awvalid,
    output logic                  o_axi_awready,
    input  logic [  AXI_ID_W-1:0] i_axi_awid,
    input  logic [AXI_ADDR_W-1:0] i_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_axi_awlen,
    input  logic [    SIZE_W-1:0] i_axi_awsize,
    input  logic [           1:0] i_axi_awburst,
    input  logic [AXI_USER_W-1:0] i_axi_awuser,
    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    input  logic [AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [AXI_STRB_W-1:0] i_axi_wstrb,
    output logic                  o_axi_bvalid,
    input  logic                  i_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_bid,
    output logic [           1:0] o_axi_bresp,

    // Domain state
    input  logic [NUM_DOMAINS-1:0]               i_dom_enable,
    input  logic [NUM_DOMAINS-1:0][WQ_CNT_W-1:0] i_dom_wr_cap,
    input  logic [NUM_DOMAINS-1:0]               i_dom_at_budget,
    input  logic [NUM_DOMAINS*NUM_BANKS-1:0]     i_at_quota,
    input  logic [NUM_RANKS*NUM_DOMAINS-1:0]     i_off_phase,
    input  logic [NUM_RANKS-1:0]                 i_quota_clear,
    input  logic                                 i_enable,
    input  logic                                 i_periodic,
    input  logic [CYC_W-1:0]                     i_prd_period,
    input  logic [7:0]                           i_prd_quiet,
    input  logic [   WQ_CNT_W-1:0]               i_wr_full_margin,
    output logic [NUM_DOMAINS-1:0]               o_wr_domain_full,

    // Write enqueue
    output logic                       o_wr_enq_valid,
    output logic    [BLOCK_ADDR_W-1:0] o_wr_enq_addr,
    output domain_t                    o_wr_enq_domain,
    output logic                       o_wr_enq_exempt,
    output logic                       o_wr_exempt_clear,
    input  logic                       i_wr_enq_ready,
    input  logic    [    WQ_IDX_W-1:0] i_wr_enq_entry,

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
  // Declarations
  // ===========================================================================
  typedef logic [WQ_CNT_W-1:0] wq_cnt_t;
  typedef logic [BEATS_W-1:0] beats_t;

  // Write queue accounting. A reserved entry belongs to an accepted AW whose
  // W beat has not arrived yet. A queued entry holds a beat until its release.
  wq_cnt_t   [ NUM_DOMAINS-1:0] reserved_r;
  wq_cnt_t   [ NUM_DOMAINS-1:0] queued_r;
  wq_cnt_t   [ NUM_DOMAINS-1:0] reserved_nxt;
  wq_cnt_t   [ NUM_DOMAINS-1:0] queued_nxt;
  wq_cnt_t                      reserved_total_r;
  wq_cnt_t                      queued_total_r;
  wq_cnt_t                      reserved_total_nxt;
  wq_cnt_t                      queued_total_nxt;
  wq_cnt_t   [ NUM_DOMAINS-1:0] dom_free;
  wq_cnt_t   [ NUM_DOMAINS-1:0] dom_free_nxt;
  wq_cnt_t                      wq_free;
  logic      [ NUM_DOMAINS-1:0] domain_full_r;

  // AW acceptance
  domain_t                      aw_domain;
  beats_t                       aw_beats;
  logic      [             1:0] aw_resp;
  logic                         aw_error;
  logic                         aw_long;
  logic                         aw_fits;
  logic                         aw_long_ok;
  logic      [ NUM_DOMAINS-1:0] dom_over_cap;
  logic      [ NUM_DOMAINS-1:0] dom_room;
  logic      [ NUM_DOMAINS-1:0] dom_idle;
  logic      [   NUM_RANKS-1:0] aw_ranks;
  logic      [   NUM_RANKS-1:0] aw_rank_held;
  logic      [   NUM_RANKS-1:0][NUM_DOMAINS-1:0] rank_quota_r;
  logic      [   NUM_RANKS-1:0][CYC_W-1:0] period_age_r;
  logic      [   NUM_RANKS-1:0][CYC_W-1:0] period_age_nxt;
  logic      [   NUM_RANKS-1:0]            period_first_r;
  logic      [   NUM_RANKS-1:0]            period_first_nxt;
  logic      [   NUM_RANKS-1:0][CYC_W:0]   period_len;
  logic      [   NUM_RANKS-1:0]            period_mid_r;
  logic signed [ NUM_RANKS-1:0][CYC_W+1:0] period_room_r;
  logic signed [     CYC_W+1:0] stream_need;
  logic                         aw_accept;
  logic                         aw_reserve;
  aw_entry_t                    aw_push_entry;
  logic      [    AW_CNT_W-1:0] outstanding_r;
  logic      [    AW_CNT_W-1:0] outstanding_nxt;
  logic                         aw_slots_low;
  logic                         stream_active_r;

  // W beats against the oldest AW
  aw_entry_t                    aw_head;
  logic                         aw_empty;
  logic                         aw_full;
  logic      [    AW_CNT_W-1:0] aw_count;
  logic                         first_beat_r;
  mem_addr_t                    beat_addr_r;
  logic      [   AXI_LEN_W-1:0] beat_count_r;
  mem_addr_t                    beat_addr;
  logic                         beat_last;
  logic                         w_accept;
  logic                         w_good;

  // Beat registered for enqueue
  logic                         beat_valid_r;
  logic                         beat_good_r;
  logic                         beat_last_r;
  logic                         beat_exempt_r;
  logic      [BLOCK_ADDR_W-1:0] beat_block_r;
  domain_t                      beat_domain_r;
  logic      [    AXI_ID_W-1:0] beat_id_r;
  logic      [             1:0] beat_resp_r;
  logic      [  AXI_DATA_W-1:0] beat_data_r;
  logic      [  AXI_STRB_W-1:0] beat_strb_r;
  logic                         exempt_clear_r;

  logic      [       WDB_W-1:0] wdb_rd_word;
  b_resp_t                      b_push_resp;
  b_resp_t                      b_head;
  logic                         b_pop;
  logic                         b_empty;
  logic                         b_full;
  logic      [    AW_CNT_W-1:0] b_count;

  // ===========================================================================
  // Free allowance
  // ===========================================================================
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_free[d]     = (i_dom_wr_cap[d] > (reserved_r[d] + queued_r[d])) ?
                        (i_dom_wr_cap[d] - reserved_r[d] - queued_r[d]) : '0;
      dom_free_nxt[d] = (i_dom_wr_cap[d] > (reserved_nxt[d] + queued_nxt[d])) ?
                        (i_dom_wr_cap[d] - reserved_nxt[d] - queued_nxt[d]) : '0;
    end
    wq_free = wq_cnt_t'(WQ_DEPTH) - reserved_total_r - queued_total_r;
  end

  // ===========================================================================
  // AW acceptance
  // ===========================================================================
  // A burst within the cap reserves all its beats at once, so its W beats
  // always find an entry. A longer burst streams: it is taken only when its
  // domain holds nothing, reserves nothing, and each of its W beats takes one
  // unreserved free entry. No other burst may reserve while it streams,
  // because such a reservation is consumed only after the stream in W order
  // and could take the entries the stream waits for. Error bursts take nothing.
  assign aw_domain = domain_t'(i_axi_awuser);

  // A build with fewer than 16 domains decodes the low bits of AxUSER
  logic unused_user;
  assign unused_user = ^i_axi_awuser;

  assign aw_beats = beats_t'(i_axi_awlen) + 1'b1;
  assign aw_resp = burst_resp(
      i_axi_awaddr, i_axi_awlen, i_axi_awsize, i_axi_awburst, i_dom_enable[aw_domain]
  );
  assign aw_error = (aw_resp != RESP_OKAY);

  // The length compares are made for every domain at once and AxUSER selects
  // single bits, so the domain decode stays short on the AWREADY path.
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_over_cap[d] = (aw_beats > beats_t'(i_dom_wr_cap[d]));
      dom_room[d]     = (aw_beats <= beats_t'(dom_free[d]));
      dom_idle[d]     = (reserved_r[d] == '0) && (queued_r[d] == '0) && !i_dom_at_budget[d];
    end
  end

  // A burst that could never fit the write queue streams as well
  assign aw_long    = dom_over_cap[aw_domain] || (aw_beats > beats_t'(WQ_DEPTH));
  assign aw_fits    = !aw_long && dom_room[aw_domain] && (aw_beats <= beats_t'(wq_free));
  assign aw_long_ok = aw_long && dom_idle[aw_domain] && !(|(aw_ranks & aw_rank_held));

  // A stream's entries are held by quota and phase like any other, and a held
  // stream stops the W channel for every domain, so a stream starts only in
  // ranks where its domain is in phase, had no pair at quota, and has time
  // left in the period for two cycles a beat and the quiet window. The quota
  // bits are registered to keep the 1024-bit reduction off the AWREADY path.
  assign aw_ranks = burst_ranks(i_axi_awaddr[RANK_ADDR_BIT:0], i_axi_awlen, i_axi_awsize);
  assign stream_need = signed'({(CYC_W + 1)'(aw_beats), 1'b0});

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      aw_rank_held[r] = i_off_phase[r*NUM_DOMAINS+int'(aw_domain)] || rank_quota_r[r][aw_domain] ||
                        (i_periodic && period_mid_r[r] && (stream_need > $signed(period_room_r[r])));
    end
  end

  // The age runs from 0 in the cycle after each period start. A burst that
  // needs more than a whole period may start at age 0. The room left after
  // the quiet window is registered, so that only the compare with the burst
  // length sits on the AWREADY path.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (i_quota_clear[r]) begin
        period_age_nxt[r] = '0;
      end else if (period_age_r[r] != '1) begin
        period_age_nxt[r] = period_age_r[r] + 1'b1;
      end else begin
        period_age_nxt[r] = period_age_r[r];
      end
    end
  end

  // Period 0 runs from enable to the rank's first start, a whole period for
  // rank 0 and half of one for rank 1. The clears of a disabled controller
  // place its age 0 in the enable cycle, one cycle earlier than for a start,
  // so it counts one cycle longer.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      period_first_nxt[r] = i_quota_clear[r] ? !i_enable : period_first_r[r];
      if (!period_first_nxt[r]) begin
        period_len[r] = (CYC_W + 1)'(i_prd_period);
      end else if (r == 0) begin
        period_len[r] = (CYC_W + 1)'(i_prd_period) + 1'b1;
      end else begin
        period_len[r] = (CYC_W + 1)'(i_prd_period >> 1) + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_quota_r   <= '0;
      period_age_r   <= '1;
      period_first_r <= '0;
      period_mid_r   <= '0;
      period_room_r  <= '0;
    end else begin
      period_age_r   <= period_age_nxt;
      period_first_r <= period_first_nxt;
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          rank_quota_r[r][d] <= !i_quota_clear[r] &&
                                |i_at_quota[d*NUM_BANKS+r*BANKS_PER_RANK+:BANKS_PER_RANK];
        end
        period_mid_r[r]  <= (period_age_nxt[r] != '0) && (period_age_nxt[r] != '1) &&
                            ((CYC_W + 1)'(period_age_nxt[r]) < period_len[r]);
        period_room_r[r] <= (CYC_W + 2)'(period_len[r]) - (CYC_W + 2)'(i_prd_quiet) -
                            (CYC_W + 2)'(period_age_nxt[r]);
      end
    end
  end

  assign o_axi_awready = i_rst_n && (int'(outstanding_r) < AW_DEPTH) &&
                         (aw_error || (!stream_active_r && (aw_fits || aw_long_ok)));
  assign aw_accept = i_axi_awvalid && o_axi_awready;
  assign aw_reserve = aw_accept && !aw_error && !aw_long;

  always_comb begin
    aw_push_entry                = '0;
    aw_push_entry.burst.id       = i_axi_awid;
    aw_push_entry.burst.addr     = i_axi_awaddr[MEM_ADDR_W-1:0];
    aw_push_entry.burst.left     = i_axi_awlen;
    aw_push_entry.burst.size     = i_axi_awsize;
    aw_push_entry.burst.burst    = i_axi_awburst;
    aw_push_entry.burst.wrap_log = wrap_log(i_axi_awlen[3:1]);
    aw_push_entry.burst.resp     = aw_resp;
    aw_push_entry.domain         = aw_domain;
    aw_push_entry.long_burst     = aw_long && !aw_error;
  end

  hz_fifo #(
      .DEPTH(AW_DEPTH),
      .WIDTH($bits(aw_entry_t))
  ) u_aw_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (aw_accept),
      .i_push_data(aw_push_entry),
      .i_pop      (w_accept && beat_last),
      .o_head     (aw_head),
      .o_empty    (aw_empty),
      .o_full     (aw_full),
      .o_count    (aw_count)
  );

  // ===========================================================================
  // W acceptance
  // ===========================================================================
  assign beat_addr = first_beat_r ? aw_head.burst.addr : beat_addr_r;
  assign beat_last = (beat_count_r == aw_head.burst.left);
  assign w_good = (aw_head.burst.resp == RESP_OKAY);

  assign o_axi_wready = i_rst_n && !aw_empty && (!w_good || !aw_head.long_burst || (wq_free != '0));
  assign w_accept = i_axi_wvalid && o_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_beat_r <= 1'b1;
      beat_count_r <= '0;
    end else if (w_accept) begin
      first_beat_r <= beat_last;
      beat_count_r <= beat_last ? '0 : beat_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_accept) begin
      beat_addr_r <=
          beat_next(beat_addr, aw_head.burst.size, aw_head.burst.burst, aw_head.burst.wrap_log);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r   <= 1'b0;
      exempt_clear_r <= 1'b0;
    end else begin
      beat_valid_r   <= w_accept;
      exempt_clear_r <= beat_valid_r && beat_good_r && beat_last_r && beat_exempt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_accept) begin
      beat_good_r   <= w_good;
      beat_last_r   <= beat_last;
      beat_exempt_r <= aw_head.long_burst;
      beat_block_r  <= beat_addr[MEM_ADDR_W-1:BLOCK_BYTES_W];
      beat_domain_r <= aw_head.domain;
      beat_id_r     <= aw_head.burst.id;
      beat_resp_r   <= aw_head.burst.resp;
      beat_data_r   <= i_axi_wdata;
      beat_strb_r   <= i_axi_wstrb & lane_mask(beat_addr[BLOCK_BYTES_W-1:0], aw_head.burst.size);
    end
  end

  // ===========================================================================
  // Write enqueue and data buffer
  // ===========================================================================
  assign o_wr_enq_valid    = beat_valid_r && beat_good_r;
  assign o_wr_enq_addr     = beat_block_r;
  assign o_wr_enq_domain   = beat_domain_r;
  assign o_wr_enq_exempt   = beat_exempt_r;
  assign o_wr_exempt_clear = exempt_clear_r;

  hz_ram_1r1w #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(WDB_W),
      .FALL_INPUTS(1'b1)
  ) u_wdb (
      .i_clk    (i_clk),
      .i_wr_en  (o_wr_enq_valid),
      .i_wr_addr(i_wr_enq_entry),
      .i_wr_data({beat_strb_r, beat_data_r}),
      .i_rd_en  (i_wdb_rd_valid),
      .i_rd_addr(i_wdb_rd_entry),
      .o_rd_data(wdb_rd_word)
  );

  assign o_wdb_rd_data = wdb_rd_word[AXI_DATA_W-1:0];
  assign o_wdb_rd_mask = ~wdb_rd_word[WDB_W-1:AXI_DATA_W];

  // ===========================================================================
  // Accounting
  // ===========================================================================
  always_comb begin
    reserved_nxt       = reserved_r;
    queued_nxt         = queued_r;
    reserved_total_nxt = reserved_total_r;
    queued_total_nxt   = queued_total_r;

    if (aw_reserve) begin
      reserved_nxt[aw_domain] = reserved_nxt[aw_domain] + wq_cnt_t'(aw_beats);
      reserved_total_nxt      = reserved_total_nxt + wq_cnt_t'(aw_beats);
    end

    // A streaming beat is counted queued from its acceptance
    if (w_accept && w_good) begin
      if (!aw_head.long_burst) begin
        reserved_nxt[aw_head.domain] = reserved_nxt[aw_head.domain] - 1'b1;
        reserved_total_nxt           = reserved_total_nxt - 1'b1;
      end
      queued_nxt[aw_head.domain] = queued_nxt[aw_head.domain] + 1'b1;
      queued_total_nxt           = queued_total_nxt + 1'b1;
    end

    if (i_wr_free_valid) begin
      queued_nxt[i_wr_free_domain] = queued_nxt[i_wr_free_domain] - 1'b1;
      queued_total_nxt             = queued_total_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r       <= '0;
      queued_r         <= '0;
      reserved_total_r <= '0;
      queued_total_r   <= '0;
      stream_active_r  <= 1'b0;
      outstanding_r    <= '0;
      domain_full_r    <= '0;
    end else begin
      reserved_r       <= reserved_nxt;
      queued_r         <= queued_nxt;
      reserved_total_r <= reserved_total_nxt;
      queued_total_r   <= queued_total_nxt;
      outstanding_r    <= outstanding_nxt;

      if (aw_accept && aw_long && !aw_error) begin
        stream_active_r <= 1'b1;
      end else if (w_accept && beat_last && aw_head.long_burst) begin
        stream_active_r <= 1'b0;
      end

      for (int d = 0; d < NUM_DOMAINS; d++) begin
        domain_full_r[d] <= (dom_free_nxt[d] < i_wr_full_margin) || i_dom_at_budget[d] ||
                            aw_slots_low;
      end
    end
  end

  // AW slots are shared by every domain, so each bit is set while fewer
  // slots are free than the status promises: the AW presented after a clear
  // bit plus the two that any domains may take in the cycles the registered
  // bit and the regulator lag behind.
  assign outstanding_nxt  = outstanding_r + AW_CNT_W'(aw_accept) - AW_CNT_W'(b_pop);
  assign aw_slots_low     = (int'(outstanding_nxt) > AW_DEPTH - AW_FULL_SLOTS);

  assign o_wr_domain_full = domain_full_r;

  // ===========================================================================
  // B responses
  // ===========================================================================
  assign b_push_resp.id   = beat_id_r;
  assign b_push_resp.resp = beat_resp_r;
  assign b_pop            = o_axi_bvalid && i_axi_bready;

  hz_fifo #(
      .DEPTH(AW_DEPTH),
      .WIDTH($bits(b_resp_t))
  ) u_b_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (beat_valid_r && beat_last_r),
      .i_push_data(b_push_resp),
      .i_pop      (b_pop),
      .o_head     (b_head),
      .o_empty    (b_empty),
      .o_full     (b_full),
      .o_count    (b_count)
  );

  assign o_axi_bvalid = i_rst_n && !b_empty;
  assign o_axi_bid    = b_head.id;
  assign o_axi_bresp  = b_head.resp;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     o_axi_bvalid && !i_axi_bready |=> o_axi_bvalid);
  a_bpayload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       o_axi_bvalid && !i_axi_bready |=>
                                       $stable(
      {o_axi_bid, o_axi_bresp}
  ));
  a_enq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_enq_valid |-> i_wr_enq_ready);
  a_aw_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_accept |-> !aw_full);
  a_b_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r && beat_last_r |-> !b_full);
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   int'(outstanding_r) == int'(aw_count) + int'(b_count) +
                                   int'(beat_valid_r && beat_last_r));
  a_wq_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                int'(reserved_total_r) + int'(queued_total_r) <= WQ_DEPTH);
  a_free_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   i_wr_free_valid |-> queued_r[i_wr_free_domain] != '0);
  a_reserve_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   aw_reserve |-> int'(aw_beats) <=
                                   int'(dom_free[aw_domain]));
  a_beat_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     w_accept && w_good && !aw_head.long_burst |->
                                     reserved_r[aw_head.domain] != '0);
  a_stream_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    w_accept && w_good && aw_head.long_burst |-> wq_free != '0);
  a_no_reset_ready :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awready && !o_axi_wready);

  // Totals track the per-domain counters
  logic [WQ_CNT_W+DOMAIN_W-1:0] reserved_sum;
  logic [WQ_CNT_W+DOMAIN_W-1:0] queued_sum;
  always_comb begin
    reserved_sum = '0;
    queued_sum   = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      reserved_sum = reserved_sum + (WQ_CNT_W + DOMAIN_W)'(reserved_r[d]);
      queued_sum   = queued_sum + (WQ_CNT_W + DOMAIN_W)'(queued_r[d]);
    end
  end
  a_reserved_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    reserved_sum == (WQ_CNT_W + DOMAIN_W)'(reserved_total_r));
  a_queued_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                  queued_sum == (WQ_CNT_W + DOMAIN_W)'(queued_total_r));
`endif

endmodule
