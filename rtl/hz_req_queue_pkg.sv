// =============================================================================
// hz_req_queue_pkg.sv : queue-internal types and address map
// =============================================================================

package hz_req_queue_pkg;

  import hz_pkg::*;

  // ===========================================================================
  // Address map
  // ===========================================================================

  // Block address (AXI address [33:6]) in bit order, most significant first
  typedef struct packed {
    logic [ROW_W-1:0]       row;   // [27:12]
    logic [RANK_W-1:0]      rank;  // [11]
    logic [BA_W-1:0]        ba;    // [10:9]
    logic [COL_BURST_W-1:0] col;   // [8:3]
    logic [BG_W-1:0]        bg;    // [2:0]
  } block_addr_t;

  // ===========================================================================
  // Starvation wait
  // ===========================================================================
  localparam int TICK_W = 4;
  localparam int WAIT_W = CYC_W - TICK_W + 1;

  // ===========================================================================
  // Activation throttle
  // ===========================================================================

  // Causes are kept apart because each has its own clear
  typedef struct packed {
    logic budget;  // pair at its activation budget, cleared at the interval boundary
    logic quota;   // pair at its periodic quota, cleared by its rank's scheduled RFM
    logic off;     // domain outside its rotation phase in this rank
  } throttle_t;

  // A new entry as seen by the older entries of its block
  typedef struct packed {
    domain_t           domain;
    throttle_t         throttle;
    logic [WAIT_W-1:0] wait_ticks;
  } newcomer_t;

  // ===========================================================================
  // Hazard links and entry references
  // ===========================================================================

  // Names one allocation of one entry. Also used for the column command on
  // the bus and for releases, so a link is matched field for field.
  typedef struct packed {
    logic                   valid;
    logic                   is_write;
    logic [ENTRY_IDX_W-1:0] entry;
    logic [GEN_W-1:0]       gen;
  } link_t;

  function automatic logic link_match(link_t link, link_t event_ref);
    return link.valid && event_ref.valid && (link.is_write == event_ref.is_write) &&
        (link.entry == event_ref.entry) && (link.gen == event_ref.gen);
  endfunction

  // ===========================================================================
  // Bank open and close events from the issued bus
  // ===========================================================================

  // The ACT row travels beside the event so that every field below is used
  // by row_effect.
  typedef struct packed {
    logic      act;         // slot 1 ACT to row_bank
    logic      pre;         // slot 1 PRE of row_bank
    logic      rank_close;  // slot 1 PREA, REFab or RFMab of row_bank's rank
    logic      set_close;   // slot 1 PREsb or REFsb of row_bank's bank set
    bank_idx_t row_bank;
    logic      col_close;   // slot 0 RDA or WRA to col_bank
    bank_idx_t col_bank;
  } row_event_t;

  typedef struct packed {
    logic opens;
    logic closes;
  } row_effect_t;

  // Bank index is {rank, bg, ba}, so the rank is the top bit and ba the bottom two
  function automatic row_effect_t row_effect(row_event_t ev, bank_idx_t bank);
    row_effect_t effect;
    logic        same_rank;
    logic        same_set;
    same_rank = (ev.row_bank[BANK_W-1] == bank[BANK_W-1]);
    same_set = same_rank && (ev.row_bank[BA_W-1:0] == bank[BA_W-1:0]);
    effect.opens = ev.act && (ev.row_bank == bank);
    effect.closes  = (ev.pre && (ev.row_bank == bank)) || (ev.rank_close && same_rank) ||
        (ev.set_close && same_set) || (ev.col_close && (ev.col_bank == bank));
    return effect;
  endfunction

endpackage
