// =============================================================================
// hz_axi_front_pkg.sv : AXI front end types and burst arithmetic
// =============================================================================

package hz_axi_front_pkg;

  import hz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int SLOT_W = $clog2(AR_SLOTS_PER_DOMAIN);
  localparam int NUM_AR_SLOTS = NUM_DOMAINS * AR_SLOTS_PER_DOMAIN;
  localparam int AR_SLOT_IDX_W = DOMAIN_W + SLOT_W;
  localparam int AR_CNT_W = SLOT_W + 1;
  localparam int SIZE_W = 3;
  localparam int BLOCK_BYTES_W = 6;
  localparam int WRAP_LOG_W = 2;
  localparam int WRAP_MASK_W = 10;
  localparam int EXTENT_W = AXI_LEN_W + 7;
  localparam logic [SIZE_W-1:0] MAX_SIZE = 3'd6;
  localparam int BEATS_W = AXI_LEN_W + 1;
  localparam int WDB_W = AXI_DATA_W + AXI_STRB_W;

  // Rank bit of the byte address, above block offset, bank group, column and bank
  localparam int RANK_ADDR_BIT = BLOCK_BYTES_W + BG_W + COL_BURST_W + BA_W;
  localparam int RANK_SUM_W = ((RANK_ADDR_BIT > EXTENT_W) ? RANK_ADDR_BIT : EXTENT_W) + 1;

  // An AR slot is counted full for o_rd_domain_full when this many or fewer are free
  localparam int AR_FREE_MARGIN = 2;

  // Writes accepted but not yet answered on B. Every write status bit is set
  // while fewer than AW_FULL_SLOTS of them are free.
  localparam int AW_DEPTH = 8;
  localparam int AW_CNT_W = $clog2(AW_DEPTH + 1);
  localparam int AW_FULL_SLOTS = 3;

  // R output queue, deep enough to cover select and RAM read at full rate
  localparam int R_OUT_DEPTH = 4;
  localparam int R_OUT_CNT_W = $clog2(R_OUT_DEPTH + 1);

  // ===========================================================================
  // Burst state
  // ===========================================================================
  typedef logic [MEM_ADDR_W-1:0] mem_addr_t;
  typedef logic [AR_SLOT_IDX_W-1:0] ar_slot_idx_t;

  // Burst as it moves through a slot: addr is the address of the next beat
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    mem_addr_t             addr;
    logic [AXI_LEN_W-1:0]  left;
    logic [SIZE_W-1:0]     size;
    logic [1:0]            burst;
    logic [WRAP_LOG_W-1:0] wrap_log;
    logic [1:0]            resp;
  } burst_t;

  // Accepted AW waiting for its W beats
  typedef struct packed {
    burst_t  burst;
    domain_t domain;
    logic    long_burst;
  } aw_entry_t;

  // R beat waiting for RREADY
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_beat_t;

  // B response waiting for BREADY
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_resp_t;

  // ===========================================================================
  // Burst arithmetic
  // ===========================================================================
  function automatic logic [SIZE_W-1:0] clamp_size(logic [SIZE_W-1:0] size);
    return (size > MAX_SIZE) ? MAX_SIZE : size;
  endfunction

  // WRAP length 2, 4, 8 or 16 as log2 minus one, from AxLEN[3:1]
  function automatic logic [WRAP_LOG_W-1:0] wrap_log(logic [3:1] len_bits);
    logic [WRAP_LOG_W-1:0] result;
    result = '0;
    if (len_bits[3]) begin
      result = 2'd3;
    end else if (len_bits[2]) begin
      result = 2'd2;
    end else if (len_bits[1]) begin
      result = 2'd1;
    end
    return result;
  endfunction

  function automatic logic wrap_len_legal(logic [AXI_LEN_W-1:0] len);
    return (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  endfunction

  // Address of the beat after the one at addr, per the AXI burst rules
  function automatic mem_addr_t beat_next(mem_addr_t addr, logic [SIZE_W-1:0] size,
                                          logic [1:0] burst, logic [WRAP_LOG_W-1:0] wlog);
    logic      [     SIZE_W-1:0] size_c;
    mem_addr_t                   size_mask;
    mem_addr_t                   aligned;
    mem_addr_t                   incr;
    mem_addr_t                   sum;
    logic      [WRAP_MASK_W-1:0] wrap_mask;
    mem_addr_t                   result;

    size_c    = clamp_size(size);
    size_mask = (mem_addr_t'(1'b1) << size_c) - 1'b1;
    aligned   = addr & ~size_mask;
    incr      = (burst == BURST_FIXED) ? '0 : (mem_addr_t'(1'b1) << size_c);
    sum       = aligned + incr;
    wrap_mask = ((WRAP_MASK_W'(2'd2) << wlog) << size_c) - 1'b1;

    if (burst == BURST_FIXED) begin
      result = addr;
    end else if (burst == BURST_WRAP) begin
      result = {
        aligned[MEM_ADDR_W-1:WRAP_MASK_W],
        (aligned[WRAP_MASK_W-1:0] & ~wrap_mask) | (sum[WRAP_MASK_W-1:0] & wrap_mask)
      };
    end else begin
      result = sum;
    end
    return result;
  endfunction

  // Byte lanes a beat at addr of the given size may drive
  function automatic logic [AXI_STRB_W-1:0] lane_mask(logic [BLOCK_BYTES_W-1:0] offset,
                                                      logic [SIZE_W-1:0] size);
    logic [BLOCK_BYTES_W-1:0] last_lane;
    logic [AXI_STRB_W-1:0]    result;

    // Size 6 wraps the lane count to zero, so the mask below becomes all ones
    last_lane = offset | ((BLOCK_BYTES_W'(1'b1) << clamp_size(size)) - 1'b1);
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      result[lane] = (BLOCK_BYTES_W'(unsigned'(lane)) >= offset) &&
                     (BLOCK_BYTES_W'(unsigned'(lane)) <= last_lane);
    end
    return result;
  endfunction

  // Response of a whole burst. The address check covers the start address and,
  // for INCR, the last beat; WRAP and FIXED bursts never leave the start's
  // 1 KiB container. DECERR wins over SLVERR.
  function automatic logic [1:0] burst_resp(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                            logic [SIZE_W-1:0] size, logic [1:0] burst,
                                            logic domain_enable);
    logic [EXTENT_W-1:0] extent;
    logic [  EXTENT_W:0] low_sum;
    logic                high_ones;
    logic                past_end;
    logic                decode_err;
    logic                slave_err;

    extent = EXTENT_W'(len) << size;
    low_sum = {1'b0, addr[EXTENT_W-1:0] & ~((EXTENT_W'(1'b1) << size) - 1'b1)} + {1'b0, extent};
    high_ones = &addr[MEM_ADDR_W-1:EXTENT_W];
    past_end = (burst == BURST_INCR) && low_sum[EXTENT_W] && high_ones;
    decode_err = (|addr[AXI_ADDR_W-1:MEM_ADDR_W]) || past_end;
    slave_err  = !domain_enable || (burst == 2'b11) || (size > MAX_SIZE) ||
                 ((burst == BURST_WRAP) && !wrap_len_legal(len));

    if (decode_err) begin
      return RESP_DECERR;
    end else if (slave_err) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // Ranks covered from the start address to start plus AxLEN beats of AxSIZE.
  // A burst spans less than the 2^RANK_ADDR_BIT bytes of one rank stripe, so
  // these two addresses name every rank it covers. WRAP and FIXED are taken
  // as INCR, which can only add a rank.
  function automatic logic [NUM_RANKS-1:0] burst_ranks(logic [RANK_ADDR_BIT:0] addr,
                                                       logic [AXI_LEN_W-1:0] len,
                                                       logic [SIZE_W-1:0] size);
    logic [RANK_SUM_W-1:0] start;
    logic [RANK_SUM_W-1:0] last;
    logic [ NUM_RANKS-1:0] ranks;

    start                  = '0;
    start[RANK_ADDR_BIT:0] = addr & ~(((RANK_ADDR_BIT + 1)'(1'b1) << size) - 1'b1);
    last                   = start + (RANK_SUM_W'(len) << size);

    ranks                       = '0;
    ranks[start[RANK_ADDR_BIT]] = 1'b1;
    ranks[last[RANK_ADDR_BIT]]  = 1'b1;
    return ranks;
  endfunction

endpackage
