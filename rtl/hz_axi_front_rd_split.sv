// =============================================================================
// hz_axi_front_rd_split.sv : AR slots and read burst splitter
// =============================================================================

module hz_axi_front_rd_split
  import hz_pkg::*;
  import hz_axi_front_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AR channel
    input  logic                  i_axi_arvalid,
    output logic                  o_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_arid,
    input  logic [AXI_ADDR_W-1:0] i_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] i_axi_arlen,
    input  logic [    SIZE_W-1:0] i_axi_arsize,
    input  logic [           1:0] i_axi_arburst,
    input  logic [AXI_USER_W-1:0] i_axi_aruser,

    // Domain state
    input  logic [NUM_DOMAINS-1:0] i_dom_enable,
    input  logic [NUM_DOMAINS-1:0] i_rd_dom_room,
    output logic [NUM_DOMAINS-1:0] o_rd_domain_full,

    // Read enqueue, one beat per cycle
    input  logic                       i_rd_enq_ready,
    output logic                       o_enq_valid,
    output logic    [BLOCK_ADDR_W-1:0] o_enq_addr,
    output domain_t                    o_enq_domain,
    output logic    [    AXI_ID_W-1:0] o_enq_id,
    output logic    [             1:0] o_enq_resp,
    output logic                       o_enq_last
);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  typedef logic [SLOT_W-1:0] slot_ptr_t;
  typedef logic [AR_CNT_W-1:0] slot_cnt_t;

  // Slot allocation per domain
  slot_cnt_t    [ NUM_DOMAINS-1:0] count_r;
  slot_cnt_t    [ NUM_DOMAINS-1:0] count_nxt;
  slot_ptr_t    [ NUM_DOMAINS-1:0] wr_ptr_r;
  slot_ptr_t    [ NUM_DOMAINS-1:0] head_ptr_r;
  logic         [ NUM_DOMAINS-1:0] domain_full_r;

  // Accepted AR, decoded in the next cycle
  logic                            ar_valid_r;
  ar_slot_idx_t                    ar_slot_r;
  logic         [    AXI_ID_W-1:0] ar_id_r;
  logic         [  AXI_ADDR_W-1:0] ar_addr_r;
  logic         [   AXI_LEN_W-1:0] ar_len_r;
  logic         [      SIZE_W-1:0] ar_size_r;
  logic         [             1:0] ar_burst_r;
  logic                            ar_enable_r;

  // Slot contents
  burst_t       [NUM_AR_SLOTS-1:0] slot_r;
  logic         [NUM_AR_SLOTS-1:0] slot_valid_r;
  logic         [NUM_AR_SLOTS-1:0] slot_tail_r;
  logic         [NUM_AR_SLOTS-1:0] slot_wait_r;
  ar_slot_idx_t [NUM_AR_SLOTS-1:0] slot_wait_on_r;

  // Slot whose last beat was split in the previous cycle
  logic                            finish_valid_r;
  ar_slot_idx_t                    finish_slot_r;

  logic                            ar_accept;
  domain_t                         ar_domain;
  ar_slot_idx_t                    ar_new_slot;
  burst_t                          ar_burst_new;
  logic         [NUM_AR_SLOTS-1:0] id_match;
  logic                            pred_found;
  logic                            pred_same_domain;
  ar_slot_idx_t                    pred_slot;
  logic                            pred_wait;

  burst_t       [ NUM_DOMAINS-1:0] head_burst;
  logic         [ NUM_DOMAINS-1:0] head_ready;
  logic                            run_r;
  logic         [ NUM_DOMAINS-1:0] split_req;
  logic         [ NUM_DOMAINS-1:0] split_grant;
  logic                            split_valid;
  domain_t                         split_domain;
  ar_slot_idx_t                    split_slot;
  burst_t                          split_burst;
  logic                            split_last;
  mem_addr_t                       split_next_addr;

  // ===========================================================================
  // AR acceptance
  // ===========================================================================
  assign ar_domain     = domain_t'(i_axi_aruser);

  // A build with fewer than 16 domains decodes the low bits of AxUSER
  logic unused_user;
  assign unused_user = ^i_axi_aruser;

  assign o_axi_arready = i_rst_n && (count_r[ar_domain] != slot_cnt_t'(AR_SLOTS_PER_DOMAIN));
  assign ar_accept     = i_axi_arvalid && o_axi_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else begin
      ar_valid_r <= ar_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_accept) begin
      ar_slot_r   <= {ar_domain, wr_ptr_r[ar_domain]};
      ar_id_r     <= i_axi_arid;
      ar_addr_r   <= i_axi_araddr;
      ar_len_r    <= i_axi_arlen;
      ar_size_r   <= i_axi_arsize;
      ar_burst_r  <= i_axi_arburst;
      ar_enable_r <= i_dom_enable[ar_domain];
    end
  end

  // ===========================================================================
  // AR decode and same-ID link
  // ===========================================================================
  assign ar_new_slot = ar_slot_r;

  always_comb begin
    ar_burst_new = '0;
    ar_burst_new.id = ar_id_r;
    ar_burst_new.addr =
        ar_addr_r[MEM_ADDR_W-1:0] & ~((mem_addr_t'(1'b1) << clamp_size(ar_size_r)) - 1'b1);
    ar_burst_new.left = ar_len_r;
    ar_burst_new.size = ar_size_r;
    ar_burst_new.burst = ar_burst_r;
    ar_burst_new.wrap_log = wrap_log(ar_len_r[3:1]);
    ar_burst_new.resp = burst_resp(ar_addr_r, ar_len_r, ar_size_r, ar_burst_r, ar_enable_r);
  end

  // The youngest unsplit AR of the same ID is the predecessor. One in the same
  // domain needs no link because the domain's slots split in order.
  always_comb begin
    pred_slot = '0;
    for (int s = 0; s < NUM_AR_SLOTS; s++) begin
      id_match[s] = slot_valid_r[s] && slot_tail_r[s] && (slot_r[s].id == ar_id_r);
      if (id_match[s]) begin
        pred_slot = pred_slot | ar_slot_idx_t'(unsigned'(s));
      end
    end
    pred_found       = |id_match;
    pred_same_domain = pred_slot[AR_SLOT_IDX_W-1:SLOT_W] == ar_new_slot[AR_SLOT_IDX_W-1:SLOT_W];
    pred_wait        = ar_valid_r && pred_found && !pred_same_domain;
  end

  // ===========================================================================
  // Split selection
  // ===========================================================================
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      head_burst[d] = slot_r[{domain_t'(unsigned'(d)), head_ptr_r[d]}];
      head_ready[d] = slot_valid_r[{domain_t'(unsigned'(d)), head_ptr_r[d]}] &&
                      !slot_wait_r[{domain_t'(unsigned'(d)), head_ptr_r[d]}];
    end
  end

  // A registered run flag keeps the reset input, which arrives late, off the
  // enqueue path into the queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign split_req = (run_r && i_rd_enq_ready) ? (head_ready & i_rd_dom_room) : '0;

  hz_axi_front_rr #(
      .N(NUM_DOMAINS)
  ) u_split_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (split_req),
      .i_advance(1'b1),
      .o_valid  (split_valid),
      .o_grant  (split_grant),
      .o_index  (split_domain)
  );

  assign split_slot = {split_domain, head_ptr_r[split_domain]};
  assign split_burst = head_burst[split_domain];
  assign split_last = (split_burst.left == '0);
  assign split_next_addr = beat_next(
      split_burst.addr, split_burst.size, split_burst.burst, split_burst.wrap_log
  );

  assign o_enq_valid = split_valid;
  assign o_enq_addr = split_burst.addr[MEM_ADDR_W-1:BLOCK_BYTES_W];
  assign o_enq_domain = split_domain;
  assign o_enq_id = split_burst.id;
  assign o_enq_resp = split_burst.resp;
  assign o_enq_last = split_last;

  // ===========================================================================
  // Slot state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= '0;
      slot_tail_r    <= '0;
      slot_wait_r    <= '0;
      finish_valid_r <= 1'b0;
    end else begin
      finish_valid_r <= split_valid && split_last;

      // Predecessor finished
      for (int s = 0; s < NUM_AR_SLOTS; s++) begin
        if (finish_valid_r && (slot_wait_on_r[s] == finish_slot_r)) begin
          slot_wait_r[s] <= 1'b0;
        end
      end

      // New AR
      if (ar_valid_r) begin
        if (pred_found) begin
          slot_tail_r[pred_slot] <= 1'b0;
        end
        slot_valid_r[ar_new_slot] <= 1'b1;
        slot_tail_r[ar_new_slot]  <= 1'b1;
        slot_wait_r[ar_new_slot]  <= pred_wait;
      end

      // Last beat split
      if (split_valid && split_last) begin
        slot_valid_r[split_slot] <= 1'b0;
        slot_tail_r[split_slot]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_valid_r) begin
      slot_r[ar_new_slot]         <= ar_burst_new;
      slot_wait_on_r[ar_new_slot] <= pred_slot;
    end
    if (split_valid) begin
      slot_r[split_slot].addr <= split_next_addr;
      slot_r[split_slot].left <= split_burst.left - 1'b1;
    end
    finish_slot_r <= split_slot;
  end

  // ===========================================================================
  // Slot counts and domain-full flags
  // ===========================================================================
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      count_nxt[d] = count_r[d];
      if (ar_accept && (ar_domain == domain_t'(unsigned'(d)))) begin
        count_nxt[d] = count_nxt[d] + 1'b1;
      end
      if (split_valid && split_last && split_grant[d]) begin
        count_nxt[d] = count_nxt[d] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      wr_ptr_r      <= '0;
      head_ptr_r    <= '0;
      domain_full_r <= '0;
    end else begin
      count_r <= count_nxt;
      if (ar_accept) begin
        wr_ptr_r[ar_domain] <= wr_ptr_r[ar_domain] + 1'b1;
      end
      if (split_valid && split_last) begin
        head_ptr_r[split_domain] <= head_ptr_r[split_domain] + 1'b1;
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        domain_full_r[d] <= int'(count_nxt[d]) >= AR_SLOTS_PER_DOMAIN - AR_FREE_MARGIN;
      end
    end
  end

  assign o_rd_domain_full = domain_full_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom_assert
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     int'(count_r[d]) <= AR_SLOTS_PER_DOMAIN);
    a_full_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   ##1 (domain_full_r[d] ==
                                   (int'(count_r[d]) >= AR_SLOTS_PER_DOMAIN - AR_FREE_MARGIN)));
  end

  a_new_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     ar_valid_r |-> !slot_valid_r[ar_new_slot]);
  a_one_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_valid_r |-> $onehot0(id_match));
  a_split_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   o_enq_valid |-> i_rd_enq_ready && i_rd_dom_room[o_enq_domain]);
  a_split_slot_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                        split_valid |-> slot_valid_r[split_slot] &&
                                        !slot_wait_r[split_slot]);
  a_no_reset_ready :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_arready);

  // Read response from the handshake cycle
  logic [1:0] accept_resp;
  assign accept_resp = burst_resp(
      i_axi_araddr, i_axi_arlen, i_axi_arsize, i_axi_arburst, i_dom_enable[ar_domain]
  );
  a_new_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_accept |=> ar_burst_new.resp == $past(
      accept_resp
  ));

  // Same-ID order: the waited-on slot is always still live
  for (genvar s = 0; s < NUM_AR_SLOTS; s++) begin : g_slot_assert
    a_wait_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   slot_valid_r[s] && slot_wait_r[s] &&
                                   !(finish_valid_r && (finish_slot_r == slot_wait_on_r[s])) |->
                                   slot_valid_r[slot_wait_on_r[s]]);
  end
`endif

endmodule
