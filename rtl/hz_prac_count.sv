// =============================================================================
// hz_prac_count.sv : per-(domain, bank) activation counts in RAM
// =============================================================================

module hz_prac_count
  import hz_pkg::*;
  import hz_refresh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Activation on the issued bus
    input logic      i_act_valid,
    input domain_t   i_act_domain,
    input bank_idx_t i_act_bank,

    // Restart every pair of a rank
    input logic [NUM_RANKS-1:0] i_clear_rank,

    // Count after the update, one cycle after it is written (three cycles
    // after the activation). The write belongs to the period in force in its
    // cycle, so a restart in the same cycle counts it in the new period, and
    // the caller compares the count against the limit applied there.
    output logic                    o_upd_valid,
    output domain_t                 o_upd_domain,
    output bank_idx_t               o_upd_bank,
    output logic      [COUNT_W-1:0] o_upd_count
);

  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;

  // ===========================================================================
  // Stage 0: activation register
  // ===========================================================================
  logic      s1_valid_r;
  domain_t   s1_domain_r;
  bank_idx_t s1_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_act_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_act_valid) begin
      s1_domain_r <= i_act_domain;
      s1_bank_r   <= i_act_bank;
    end
  end

  // ===========================================================================
  // Stage 1: read the word of the bank
  // ===========================================================================
  logic                         s2_valid_r;
  domain_t                      s2_domain_r;
  bank_idx_t                    s2_bank_r;
  logic      [COUNT_WORD_W-1:0] rd_data;
  logic      [COUNT_WORD_W-1:0] wr_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_domain_r <= s1_domain_r;
      s2_bank_r   <= s1_bank_r;
    end
  end

  hz_ram_1r1w #(
      .DEPTH(COUNT_WORDS),
      .WIDTH(COUNT_WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s2_valid_r),
      .i_wr_addr(count_addr(s2_domain_r, s2_bank_r)),
      .i_wr_data(wr_data),
      .i_rd_en  (s1_valid_r),
      .i_rd_addr(count_addr(s1_domain_r, s1_bank_r)),
      .o_rd_data(rd_data)
  );

  // ===========================================================================
  // Stage 2: add one and write back
  // ===========================================================================
  logic [        PAIRS-1:0] pair_valid;
  logic [        PAIRS-1:0] unused_pair_valid_nxt;
  logic [      COUNT_W-1:0] old_count;
  logic [      COUNT_W-1:0] new_count;
  logic [$clog2(PAIRS)-1:0] s2_pair;
  logic [ COUNT_LANE_W-1:0] s2_lane;
  logic                     s2_restart;

  assign s2_pair = {s2_domain_r, s2_bank_r};
  assign s2_lane = s2_domain_r[COUNT_LANE_W-1:0];
  assign s2_restart = i_clear_rank[s2_bank_r[BANK_W-1]];
  assign old_count  = (pair_valid[s2_pair] && !s2_restart) ?
                      rd_data[int'(s2_lane)*COUNT_W+:COUNT_W] : '0;
  assign new_count = (old_count == '1) ? old_count : old_count + 1'b1;

  always_comb begin
    wr_data                                 = rd_data;
    wr_data[int'(s2_lane)*COUNT_W+:COUNT_W] = new_count;
  end

  // Restart first, then the write of this cycle, which opens the new period
  hz_prac_pair_flags u_valid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear_rank(i_clear_rank),
      .i_set_valid (s2_valid_r),
      .i_set_domain(s2_domain_r),
      .i_set_bank  (s2_bank_r),
      .o_flags     (pair_valid),
      .o_flags_nxt (unused_pair_valid_nxt)
  );

  // ===========================================================================
  // Stage 3: count register for the caller's compare
  // ===========================================================================
  logic                    s3_valid_r;
  domain_t                 s3_domain_r;
  bank_idx_t               s3_bank_r;
  logic      [COUNT_W-1:0] s3_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_domain_r <= s2_domain_r;
      s3_bank_r   <= s2_bank_r;
      s3_count_r  <= new_count;
    end
  end

  assign o_upd_valid  = s3_valid_r;
  assign o_upd_domain = s3_domain_r;
  assign o_upd_bank   = s3_bank_r;
  assign o_upd_count  = s3_count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Two updates of one word are to one bank, so at least tRC apart. The
  // read-modify-write needs them two cycles apart at the least.
  a_word_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    (i_act_valid && s1_valid_r)
                                    |-> (count_addr(
      i_act_domain, i_act_bank
  ) != count_addr(
      s1_domain_r, s1_bank_r
  )));
  a_upd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> !$isunknown(
      {o_upd_domain, o_upd_bank, o_upd_count}
  ));
`endif

endmodule
