// =============================================================================
// hz_req_queue_age.sv : age matrix of one queue
// =============================================================================

module hz_req_queue_age #(
    parameter int DEPTH = 64,
    parameter int IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [DEPTH-1:0] i_valid,
    input logic             i_alloc,
    input logic [IDX_W-1:0] i_alloc_entry,

    // Row i, bit j: entry j is older than entry i
    output logic [DEPTH-1:0] o_older[DEPTH]
);

  // ===========================================================================
  // Upper triangle
  // ===========================================================================

  // Only pairs i < j are stored, set when j is older than i, and the lower
  // half is their complement. Every allocation rewrites the row and column of
  // its entry, so the later allocation of a valid pair leaves its bit right,
  // and bits of released entries are masked at the output.
  localparam int PAIRS = DEPTH * (DEPTH - 1) / 2;

  function automatic int pair_index(int i, int j);
    return i * DEPTH - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  logic [PAIRS-1:0] upper_r;
  logic [PAIRS-1:0] upper_nxt;
  logic [DEPTH-1:0] alloc_hot;

  assign alloc_hot = i_alloc ? (DEPTH'(1'b1) << i_alloc_entry) : '0;

  for (genvar i = 0; i < DEPTH; i++) begin : g_row
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_col
      localparam int PAIR = pair_index(i, j);
      assign upper_nxt[PAIR] = alloc_hot[i] || (!alloc_hot[j] && upper_r[PAIR]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_r <= '0;
    end else begin
      upper_r <= upper_nxt;
    end
  end

  // ===========================================================================
  // Full matrix
  // ===========================================================================
  for (genvar i = 0; i < DEPTH; i++) begin : g_older
    for (genvar j = 0; j < DEPTH; j++) begin : g_bit
      if (j > i) begin : g_upper
        assign o_older[i][j] = i_valid[i] && i_valid[j] && upper_r[pair_index(i, j)];
      end else if (j < i) begin : g_lower
        assign o_older[i][j] = i_valid[i] && i_valid[j] && !upper_r[pair_index(j, i)];
      end else begin : g_self
        assign o_older[i][j] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic             alloc_past;
  logic [IDX_W-1:0] alloc_entry_past;

  always_ff @(posedge i_clk) begin
    alloc_past       <= i_rst_n && i_alloc;
    alloc_entry_past <= i_alloc_entry;
  end

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !i_valid[i_alloc_entry]);

  // A new entry is younger than every other valid entry
  a_alloc_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       alloc_past |-> (o_older[alloc_entry_past] ==
                                                       (i_valid & ~(DEPTH'(1'b1) << alloc_entry_past))));
`endif

endmodule
