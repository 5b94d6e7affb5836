// =============================================================================
// hz_prac_hh.sv : per-bank heavy-hitter tables and rank maxima
// =============================================================================

module hz_prac_hh
  import hz_pkg::*;
#(
    parameter int HH_COUNT_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issued bus, slot 1
    input logic                   i_act_valid,
    input domain_t                i_act_domain,
    input bank_idx_t              i_act_bank,
    input logic      [ ROW_W-1:0] i_act_row,
    input logic                   i_rfm_valid,
    input logic      [RANK_W-1:0] i_rfm_rank,

    // Running maximum per rank
    output logic    [HH_COUNT_W-1:0] o_max_count [NUM_RANKS],
    output domain_t                  o_max_domain[NUM_RANKS],
    output logic    [    RANK_W-1:0] o_max_newest
);

  localparam int ENTRIES = 2;

  typedef logic [HH_COUNT_W-1:0] hh_count_t;

  localparam hh_count_t COUNT_MAX = '1;

  // ===========================================================================
  // Tables
  // ===========================================================================
  // The owner of an entry is the domain of its last raise. Only the rank
  // maximum reads it, so it is kept there and not in the tables.
  logic      [ ROW_W-1:0] row_r         [NUM_BANKS][ENTRIES];
  hh_count_t              count_r       [NUM_BANKS][ENTRIES];

  // ===========================================================================
  // Input registers
  // ===========================================================================
  logic                   s1_act_r;
  logic                   s1_rfm_r;
  domain_t                s1_domain_r;
  bank_idx_t              s1_bank_r;
  logic      [ ROW_W-1:0] s1_row_r;
  logic      [RANK_W-1:0] s1_rfm_rank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_act_r <= 1'b0;
      s1_rfm_r <= 1'b0;
    end else begin
      s1_act_r <= i_act_valid;
      s1_rfm_r <= i_rfm_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_domain_r   <= i_act_domain;
    s1_bank_r     <= i_act_bank;
    s1_row_r      <= i_act_row;
    s1_rfm_rank_r <= i_rfm_rank;
  end

  // ===========================================================================
  // Stage 1: read the bank and compare rows
  // ===========================================================================
  logic      [  ROW_W-1:0] read_row   [ENTRIES];
  hh_count_t               read_count [ENTRIES];
  logic      [ENTRIES-1:0] read_match;
  logic      [ENTRIES-1:0] read_empty;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      read_row[e]   = row_r[s1_bank_r][e];
      read_count[e] = count_r[s1_bank_r][e];
      read_empty[e] = (read_count[e] == '0);
      read_match[e] = !read_empty[e] && (read_row[e] == s1_row_r);
    end
  end

  logic                    s2_act_r;
  logic                    s2_rfm_r;
  domain_t                 s2_domain_r;
  bank_idx_t               s2_bank_r;
  logic      [  ROW_W-1:0] s2_row_r;
  logic      [ RANK_W-1:0] s2_rfm_rank_r;
  logic      [ENTRIES-1:0] s2_match_r;
  logic      [ENTRIES-1:0] s2_empty_r;
  hh_count_t               s2_count_r    [ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_act_r <= 1'b0;
      s2_rfm_r <= 1'b0;
    end else begin
      s2_act_r <= s1_act_r;
      s2_rfm_r <= s1_rfm_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_domain_r   <= s1_domain_r;
    s2_bank_r     <= s1_bank_r;
    s2_row_r      <= s1_row_r;
    s2_rfm_rank_r <= s1_rfm_rank_r;
    s2_match_r    <= read_match;
    s2_empty_r    <= read_empty;
    for (int e = 0; e < ENTRIES; e++) begin
      s2_count_r[e] <= read_count[e];
    end
  end

  // ===========================================================================
  // Stage 2: Misra-Gries step and write back
  // ===========================================================================
  // A matching entry is raised and taken over by the domain of the ACT. With
  // no match, the lower empty entry takes the row. With both entries taken,
  // both are lowered and keep their rows and owners.
  logic      hit;
  logic      take;
  logic      pick;
  hh_count_t raised;
  hh_count_t lowered   [ENTRIES];
  logic      inc_valid;
  hh_count_t inc_count;

  assign hit = s2_match_r != '0;
  assign take = !hit && (s2_empty_r != '0);
  assign pick = hit ? !s2_match_r[0] : !s2_empty_r[0];

  assign raised = hit ? ((s2_count_r[pick] == COUNT_MAX) ? COUNT_MAX : s2_count_r[pick] + 1'b1) :
      hh_count_t'(1);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      lowered[e] = s2_count_r[e] - 1'b1;
    end
  end

  assign inc_valid = s2_act_r && (hit || take);
  assign inc_count = raised;

  // An RFMab clears the top entry of every bank of its rank, entry 0 on a tie
  logic [NUM_BANKS-1:0] rfm_bank;
  logic [NUM_BANKS-1:0] rfm_top;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rfm_bank[b] = s2_rfm_r && (b / BANKS_PER_RANK == int'(s2_rfm_rank_r));
      rfm_top[b]  = count_r[b][1] > count_r[b][0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int e = 0; e < ENTRIES; e++) begin
          count_r[b][e] <= '0;
        end
      end
    end else begin
      if (s2_act_r) begin
        if (hit || take) begin
          count_r[s2_bank_r][pick] <= raised;
        end else begin
          for (int e = 0; e < ENTRIES; e++) begin
            count_r[s2_bank_r][e] <= lowered[e];
          end
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rfm_bank[b]) begin
          count_r[b][rfm_top[b]] <= '0;
        end
      end
    end
  end

  // A row is read only while its count is above zero
  always_ff @(posedge i_clk) begin
    if (s2_act_r && take) begin
      row_r[s2_bank_r][pick] <= s2_row_r;
    end
  end

  // ===========================================================================
  // Stage 3: running maximum per rank
  // ===========================================================================
  logic                      s3_inc_r;
  logic      [   RANK_W-1:0] s3_rank_r;
  hh_count_t                 s3_count_r;
  domain_t                   s3_domain_r;
  logic      [NUM_RANKS-1:0] s3_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_inc_r   <= 1'b0;
      s3_clear_r <= '0;
    end else begin
      s3_inc_r <= inc_valid;
      for (int r = 0; r < NUM_RANKS; r++) begin
        s3_clear_r[r] <= s2_rfm_r && (s2_rfm_rank_r == RANK_W'(unsigned'(r)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s3_rank_r   <= s2_bank_r[BANK_W-1];
    s3_count_r  <= inc_count;
    s3_domain_r <= s2_domain_r;
  end

  hh_count_t              max_count_r  [NUM_RANKS];
  domain_t                max_domain_r [NUM_RANKS];
  logic      [RANK_W-1:0] max_newest_r;

  // Equal counts move the maximum, so the latest raise names the domain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_newest_r <= '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        max_count_r[r]  <= '0;
        max_domain_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (s3_clear_r[r]) begin
          max_count_r[r] <= '0;
        end else if (s3_inc_r && (s3_rank_r == RANK_W'(unsigned'(r))) &&
                     (s3_count_r >= max_count_r[r])) begin
          max_count_r[r]  <= s3_count_r;
          max_domain_r[r] <= s3_domain_r;
          max_newest_r    <= RANK_W'(unsigned'(r));
        end
      end
    end
  end

  assign o_max_count  = max_count_r;
  assign o_max_domain = max_domain_r;
  assign o_max_newest = max_newest_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The read in stage 1 never sees a bank that stage 2 is writing. ACTs to
  // one bank are tRC apart and an RFMab is never within two cycles of an ACT
  // to its rank.
  a_no_act_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_act_r && s2_act_r |-> (s1_bank_r != s2_bank_r));
  a_no_rfm_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_act_r && s2_rfm_r |-> (s1_bank_r[BANK_W-1] != s2_rfm_rank_r));
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_act_valid && i_rfm_valid));
  a_single_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_act_r |-> $onehot0(read_match));
`endif

endmodule
