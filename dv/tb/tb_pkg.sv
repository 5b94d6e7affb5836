// =============================================================================
// tb_pkg.sv : testbench types, random source and AXI masters
// =============================================================================

package tb_pkg;

  import hz_pkg::*;

  // ===========================================================================
  // Types and constants
  // ===========================================================================
  typedef logic [AXI_DATA_W-1:0] data_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_ID_W-1:0] id_t;
  typedef logic [BLOCK_ADDR_W-1:0] block_t;

  localparam int BLOCK_BYTES = 64;
  localparam int PAGE_BYTES = 4096;
  localparam int ROW_SHIFT = 18;
  localparam int NUM_IDS = 1 << AXI_ID_W;

  // Legal response sets are one-hot per code
  localparam logic [3:0] RESP_SET_OKAY = 4'b0001;
  localparam logic [3:0] RESP_SET_SLVERR = 4'b0100;
  localparam logic [3:0] RESP_SET_DECERR = 4'b1000;

  typedef enum int {
    ERR_NONE,
    ERR_DECODE,
    ERR_BURST_TYPE,
    ERR_WRAP_LEN,
    ERR_SIZE,
    ERR_EXCLUSIVE
  } err_kind_e;

  // Master-to-slave pins of the AXI port
  typedef struct {
    logic       awvalid;
    id_t        awid;
    addr_t      awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic       awlock;
    logic [3:0] awuser;
    logic       wvalid;
    data_t      wdata;
    strb_t      wstrb;
    logic       wlast;
    logic       bready;
    logic       arvalid;
    id_t        arid;
    addr_t      araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic       arlock;
    logic [3:0] aruser;
    logic       rready;
  } axi_m2s_t;

  // Slave-to-master pins of the AXI port
  typedef struct {
    logic       awready;
    logic       wready;
    logic       bvalid;
    id_t        bid;
    logic [1:0] bresp;
    logic       arready;
    logic       rvalid;
    id_t        rid;
    data_t      rdata;
    logic [1:0] rresp;
    logic       rlast;
  } axi_s2m_t;

  // ===========================================================================
  // Address and data helpers
  // ===========================================================================
  function automatic addr_t make_addr(int unsigned rank, int unsigned bg, int unsigned ba,
                                      int unsigned row, int unsigned col_idx);
    addr_t addr;
    addr = '0;
    addr[6 +: BG_W] = bg[BG_W-1:0];
    addr[6+BG_W +: COL_BURST_W] = col_idx[COL_BURST_W-1:0];
    addr[6+BG_W+COL_BURST_W +: BA_W] = ba[BA_W-1:0];
    addr[6+BG_W+COL_BURST_W+BA_W] = rank[0];
    addr[7+BG_W+COL_BURST_W+BA_W +: ROW_W] = row[ROW_W-1:0];
    return addr;
  endfunction

  // Key of the reference model's outstanding requests per domain, bank and row
  typedef struct packed {
    domain_t          domain;
    bank_idx_t        bank;
    logic [ROW_W-1:0] row;
  } pending_key_t;

  function automatic block_t block_of(addr_t addr);
    return addr[MEM_ADDR_W-1:6];
  endfunction

  // Unwritten memory reads as this pattern
  function automatic data_t init_pattern(block_t block);
    data_t data;
    for (int k = 0; k < 8; k++) begin
      data[k*64+:64] = {32'(block), 32'h5A00_0000 | 32'(k)};
    end
    return data;
  endfunction

  function automatic data_t byte_mask(strb_t mask);
    data_t wide;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      wide[i*8+:8] = {8{mask[i]}};
    end
    return wide;
  endfunction

  function automatic bit wrap_len_ok(logic [7:0] len);
    return (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  endfunction

  // Address of beat n as defined by AXI4
  function automatic addr_t beat_addr(addr_t start, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst, int unsigned n);
    longint unsigned nbytes;
    longint unsigned total;
    longint unsigned aligned;
    longint unsigned lower;
    longint unsigned addr;
    nbytes  = longint'(1) << size;
    total   = nbytes * (longint'(len) + 1);
    aligned = longint'(start) & ~(nbytes - 1);
    if (burst == BURST_FIXED) return start;
    if (n == 0) return start;
    addr = aligned + longint'(n) * nbytes;
    if ((burst == BURST_WRAP) && wrap_len_ok(len)) begin
      lower = longint'(start) & ~(total - 1);
      if (addr >= lower + total) addr = addr - total;
    end
    return addr_t'(addr);
  endfunction

  // Byte lanes of beat n on the 64-byte data bus
  function automatic strb_t beat_lanes(addr_t start, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst, int unsigned n);
    addr_t addr;
    int unsigned nbytes;
    int unsigned low;
    int unsigned high;
    strb_t lanes;
    if (size > 3'd6) return '1;
    addr = beat_addr(start, len, size, burst, n);
    nbytes = 1 << size;
    low = int'(addr[5:0]);
    high = int'(addr[5:0] & ~6'(nbytes - 1)) + nbytes - 1;
    lanes = '0;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if ((i >= low) && (i <= high)) lanes[i] = 1'b1;
    end
    return lanes;
  endfunction

  // Response of a burst, one bit per RESP code, in the priority order of the
  // specification
  function automatic logic [3:0] burst_resp(addr_t addr, logic [7:0] len, logic [2:0] size,
                                            logic [1:0] burst, bit domain_enabled);
    if (addr[AXI_ADDR_W-1:MEM_ADDR_W] != '0) return RESP_SET_DECERR;
    if (!domain_enabled) return RESP_SET_SLVERR;
    if (burst == 2'b11) return RESP_SET_SLVERR;
    if ((burst == BURST_WRAP) && !wrap_len_ok(len)) return RESP_SET_SLVERR;
    if (size > 3'd6) return RESP_SET_SLVERR;
    return RESP_SET_OKAY;
  endfunction

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      RESP_OKAY:   return "OKAY";
      RESP_EXOKAY: return "EXOKAY";
      RESP_SLVERR: return "SLVERR";
      default:     return "DECERR";
    endcase
  endfunction

  function automatic string resp_set_name(logic [3:0] set);
    string text;
    text = "";
    for (int i = 0; i < 4; i++) begin
      if (set[i]) text = {text, (text == "") ? "" : "|", resp_name(2'(i))};
    end
    return text;
  endfunction

  // ===========================================================================
  // Random source
  // ===========================================================================
  // xorshift64* keeps every stream independent of the simulator's own
  // random state, so a seed gives the same traffic on every build.
  class tb_rng;
    local bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      bit [63:0] span;
      if (high <= low) return low;
      span = 64'(high - low) + 1;
      return low + int'(next() % span);
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < 64'(percent);
    endfunction

    function data_t data();
      data_t value;
      for (int i = 0; i < AXI_DATA_W / 64; i++) value[i*64+:64] = next();
      return value;
    endfunction
  endclass

  // ===========================================================================
  // AXI burst
  // ===========================================================================
  class tb_axi_burst;
    bit                is_write;
    id_t               id;
    addr_t             addr;
    logic        [7:0] len;
    logic        [2:0] size;
    logic        [1:0] burst;
    bit                lock;
    logic        [3:0] domain;
    int unsigned       gap;
    bit                aw_done;
    bit                special;
    bit                stream;
    data_t             wdata    [$];
    strb_t             wstrb    [$];

    function int unsigned beats();
      return int'(len) + 1;
    endfunction

    function string describe();
      return $sformatf(
          "%s id=%0d dom=%0d addr=%h len=%0d size=%0d burst=%0d lock=%0d",
          is_write ? "WR" : "RD",
          id,
          domain,
          addr,
          len,
          size,
          burst,
          lock
      );
    endfunction
  endclass

  // ===========================================================================
  // Traffic knobs
  // ===========================================================================
  class tb_traffic;
    int unsigned write_pct        = 50;
    int unsigned incr_pct         = 70;
    int unsigned wrap_pct         = 15;
    int unsigned narrow_pct       = 15;
    int unsigned long_pct         = 5;
    int unsigned max_len          = 255;
    int unsigned unaligned_pct    = 10;
    int unsigned partial_strb_pct = 30;
    int unsigned max_gap          = 3;
    int unsigned error_pct        = 0;
    addr_t       base             = '0;
    int unsigned rows             = 4;
    int unsigned blocks           = 4096;
    int unsigned id_base          = 0;
    int unsigned id_count         = 4;
  endclass

  // ===========================================================================
  // AXI master of one domain
  // ===========================================================================
  class tb_axi_master;
    int unsigned   domain;
    tb_rng         rng;
    tb_axi_burst   rd_q           [$];
    tb_axi_burst   wr_q           [$];
    int unsigned   rd_outstanding;
    int unsigned   wr_outstanding;
    int unsigned   rd_limit;
    int unsigned   wr_limit;
    longint signed rd_hold_until;
    longint signed wr_hold_until;
    int unsigned   bursts_sent;

    function new(int unsigned domain_index, longint unsigned seed);
      domain = domain_index;
      rng = new(seed);
      flush();
      rd_limit = 0;
      wr_limit = 0;
      bursts_sent = 0;
    endfunction

    function void flush();
      rd_q.delete();
      wr_q.delete();
      rd_outstanding = 0;
      wr_outstanding = 0;
      rd_hold_until  = 0;
      wr_hold_until  = 0;
    endfunction

    function bit idle();
      return (rd_q.size() == 0) && (wr_q.size() == 0);
    endfunction

    // Next burst of one direction, held back by the gap of the one after it
    function tb_axi_burst take(bit is_write, longint signed now);
      tb_axi_burst b;
      if (is_write) begin
        b = wr_q.pop_front();
        wr_outstanding++;
        wr_hold_until = now + 1 + ((wr_q.size() != 0) ? longint'(wr_q[0].gap) : 0);
      end else begin
        b = rd_q.pop_front();
        rd_outstanding++;
        rd_hold_until = now + 1 + ((rd_q.size() != 0) ? longint'(rd_q[0].gap) : 0);
      end
      return b;
    endfunction

    // Direct burst construction
    function tb_axi_burst make(bit is_write, addr_t addr, int unsigned beats, int unsigned size,
                               logic [1:0] burst, int unsigned id, int unsigned gap = 0,
                               bit lock = 0, int unsigned partial_pct = 0);
      tb_axi_burst b;
      b = new();
      b.is_write = is_write;
      b.id = id_t'(id);
      b.addr = addr;
      b.len = 8'(beats - 1);
      b.size = 3'(size);
      b.burst = burst;
      b.lock = lock;
      b.domain = 4'(domain);
      b.gap = gap;
      b.aw_done = 0;
      if (is_write) begin
        for (int unsigned n = 0; n < beats; n++) begin
          strb_t lanes;
          strb_t strobe;
          lanes  = beat_lanes(b.addr, b.len, b.size, b.burst, n);
          strobe = lanes;
          if (rng.chance(partial_pct)) strobe = lanes & strb_t'(rng.next());
          b.wdata.push_back(rng.data());
          b.wstrb.push_back(strobe);
        end
      end
      return b;
    endfunction

    function void push(tb_axi_burst b);
      if (b.is_write) wr_q.push_back(b);
      else rd_q.push_back(b);
      bursts_sent++;
    endfunction

    function void add(bit is_write, addr_t addr, int unsigned beats, int unsigned size,
                      logic [1:0] burst, int unsigned id, int unsigned gap = 0, bit lock = 0,
                      int unsigned partial_pct = 0);
      push(make(is_write, addr, beats, size, burst, id, gap, lock, partial_pct));
    endfunction

    // Burst with one error cause, sized and placed around addr
    function void add_error(bit is_write, err_kind_e kind, addr_t addr, int unsigned id);
      case (kind)
        ERR_DECODE: begin
          addr_t alias_addr;
          alias_addr = addr;
          alias_addr[AXI_ADDR_W-1-rng.range(0, 5)] = 1'b1;
          add(is_write, alias_addr, rng.range(1, 4), 6, BURST_INCR, id);
        end
        ERR_BURST_TYPE: add(is_write, addr, rng.range(1, 4), 6, 2'b11, id);
        ERR_WRAP_LEN: begin
          int unsigned beats;
          beats = rng.chance(50) ? 3 : rng.range(5, 7);
          add(is_write, addr, beats, 6, BURST_WRAP, id);
        end
        ERR_SIZE: add(is_write, {addr[AXI_ADDR_W-1:7], 7'd0}, rng.range(1, 2), 7, BURST_INCR, id);
        ERR_EXCLUSIVE: add(is_write, addr, 1, 6, BURST_INCR, id, 0, 1);
        default: add(is_write, addr, 1, 6, BURST_INCR, id);
      endcase
    endfunction

    // Random burst drawn from the traffic knobs
    function tb_axi_burst random_burst(tb_traffic t);
      bit is_write;
      logic [1:0] burst;
      int unsigned size;
      int unsigned beats;
      int unsigned row;
      int unsigned block;
      int unsigned offset;
      int unsigned nbytes;
      longint unsigned addr;
      int unsigned pick;

      is_write = rng.chance(t.write_pct);
      pick = rng.range(0, 99);
      if (pick < t.incr_pct) burst = BURST_INCR;
      else if (pick < t.incr_pct + t.wrap_pct) burst = BURST_WRAP;
      else burst = BURST_FIXED;
      size = rng.chance(t.narrow_pct) ? rng.range(0, 5) : 6;
      nbytes = 1 << size;

      row = rng.range(0, t.rows - 1);
      block = rng.range(0, t.blocks - 1);
      offset = rng.chance(t.unaligned_pct) ? rng.range(0, 63) : rng.range(0, 63) & ~(nbytes - 1);
      if (burst == BURST_WRAP) offset = offset & ~(nbytes - 1);
      addr = longint'(t.base) + (longint'(row) << ROW_SHIFT) + longint'(block) * BLOCK_BYTES +
          offset;

      case (burst)
        BURST_WRAP:  beats = 2 << rng.range(0, 3);
        BURST_FIXED: beats = rng.range(1, 16);
        default: begin
          int unsigned room;
          if (rng.chance(t.long_pct)) beats = rng.range(17, t.max_len + 1);
          else if (rng.chance(50)) beats = 1;
          else beats = rng.range(2, 16);
          room = (PAGE_BYTES - int'(addr[11:0] & ~12'(nbytes - 1))) >> size;
          if (beats > room) beats = room;
        end
      endcase

      return make(
          is_write,
          addr_t'(addr),
          beats,
          size,
          burst,
          rng.range(
              t.id_base, t.id_base + t.id_count - 1
          ),
          rng.range(
              0, t.max_gap
          ),
          0,
          t.partial_strb_pct
      );
    endfunction

    function void gen_random(int unsigned count, tb_traffic t);
      for (int unsigned i = 0; i < count; i++) begin
        if ((t.error_pct != 0) && rng.chance(t.error_pct)) begin
          err_kind_e kind;
          kind = err_kind_e'(rng.range(int'(ERR_DECODE), int'(ERR_EXCLUSIVE)));
          add_error(rng.chance(t.write_pct), kind, t.base + addr_t'(rng.range(0, t.blocks - 1
                    ) * BLOCK_BYTES), rng.range(t.id_base, t.id_base + t.id_count - 1));
        end else begin
          push(random_burst(t));
        end
      end
    endfunction

    // Full-width INCR bursts over consecutive blocks
    function void gen_sequential(addr_t start, int unsigned total_beats, int unsigned burst_beats,
                                 bit is_write, int unsigned id);
      addr_t addr;
      int unsigned left;
      addr = start;
      left = total_beats;
      while (left > 0) begin
        int unsigned beats;
        int unsigned room;
        beats = (left < burst_beats) ? left : burst_beats;
        room  = (PAGE_BYTES - int'(addr[11:0])) / BLOCK_BYTES;
        if (beats > room) beats = room;
        add(is_write, addr, beats, 6, BURST_INCR, id);
        addr = addr + addr_t'(beats * BLOCK_BYTES);
        left = left - beats;
      end
    endfunction

    // Single-beat reads cycling through a set of rows
    function void gen_hammer(addr_t targets[$], int unsigned count, int unsigned id);
      for (int unsigned i = 0; i < count; i++) begin
        add(0, targets[i%targets.size()], 1, 6, BURST_INCR, id);
      end
    endfunction
  endclass

  // ===========================================================================
  // Fabric: merges the domain masters onto the one AXI port
  // ===========================================================================
  class tb_fabric;
    tb_axi_master                      master           [NUM_DOMAINS];
    tb_rng                             rng;

    // Knobs
    int unsigned                       ar_idle_pct;
    int unsigned                       aw_idle_pct;
    int unsigned                       w_idle_pct;
    int unsigned                       rready_pct;
    int unsigned                       bready_pct;
    int unsigned                       full_lag;
    bit                                honour_full;
    bit                                check_ar_take;
    int unsigned                       aw_take_beats;
    bit                                w_with_aw;
    bit                                aw_stream_exempt;
    int unsigned                       wr_cap           [NUM_DOMAINS];
    int unsigned                       stream_cap       [NUM_DOMAINS];
    bit                                dom_enabled      [NUM_DOMAINS];

    // State
    axi_m2s_t                          pins;
    tb_axi_burst                       ar_cur;
    tb_axi_burst                       aw_cur;
    tb_axi_burst                       w_cur;
    int unsigned                       w_beat;
    tb_axi_burst                       w_order          [          $];
    bit                                ar_must_take;
    bit                                aw_must_take;
    bit                                flush_req;
    logic            [NUM_DOMAINS-1:0] rd_full_hist     [          4];
    logic            [NUM_DOMAINS-1:0] wr_full_hist     [          4];
    int unsigned                       ar_next;
    int unsigned                       aw_next;
    int unsigned                       rd_owner         [    NUM_IDS] [$];
    tb_axi_burst                       wr_owner         [    NUM_IDS] [$];
    int unsigned                       special_writes;
    longint signed                     last_aw_take     [NUM_DOMAINS];
    longint unsigned                   aw_beats         [NUM_DOMAINS];
    string                             aw_take_note;
    int unsigned                       streams;
    longint signed                     stream_end;
    longint unsigned                   ar_window_takes;
    longint unsigned                   aw_window_takes;
    bit                                ar_in_window;
    bit                                aw_in_window;
    longint unsigned                   wr_freed         [NUM_DOMAINS];
    longint signed                     wr_cmd_q         [NUM_DOMAINS] [$];
    longint signed                     now;
    int unsigned                       errors;
    string                             messages         [          $];
    longint unsigned                   full_holds;
    tb_axi_burst                       stream_burst;
    longint unsigned                   stream_count;

    function new(longint unsigned seed);
      rng = new(seed * 7919 + 17);
      for (int d = 0; d < NUM_DOMAINS; d++)
        master[d] = new(d, seed * 104729 + longint'(d) * 31 + 1);
      ar_idle_pct = 0;
      aw_idle_pct = 0;
      w_idle_pct = 0;
      rready_pct = 100;
      bready_pct = 100;
      full_lag = 2;
      honour_full = 1;
      check_ar_take = 1;
      aw_take_beats = 1;
      w_with_aw = 1;
      aw_stream_exempt = 1;
      ar_window_takes = 0;
      aw_window_takes = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        wr_cap[d] = DOM_CFG_RESET.wr_cap;
        stream_cap[d] = DOM_CFG_RESET.wr_cap;
        dom_enabled[d] = 1;
      end
      errors = 0;
      full_holds = 0;
      stream_count = 0;
      flush_req = 0;
      now = 0;
      for (int i = 0; i < 4; i++) begin
        rd_full_hist[i] = '0;
        wr_full_hist[i] = '0;
      end
      do_flush();
    endfunction

    function void set_backpressure(int unsigned valid_idle_pct, int unsigned ready_pct);
      ar_idle_pct = valid_idle_pct;
      aw_idle_pct = valid_idle_pct;
      w_idle_pct  = valid_idle_pct;
      rready_pct  = ready_pct;
      bready_pct  = ready_pct;
    endfunction

    local function void error(string text);
      errors++;
      if (messages.size() < 16) messages.push_back($sformatf("cycle %0d: %s", now, text));
      if (errors <= 16) $display("[fabric] cycle %0d: %s", now, text);
    endfunction

    local function void do_flush();
      for (int d = 0; d < NUM_DOMAINS; d++) master[d].flush();
      ar_cur = null;
      aw_cur = null;
      w_cur  = null;
      w_beat = 0;
      w_order.delete();
      ar_must_take = 0;
      aw_must_take = 0;
      ar_next = 0;
      aw_next = 0;
      special_writes = 0;
      streams = 0;
      stream_end = -100;
      stream_burst = null;
      ar_in_window = 0;
      aw_in_window = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        last_aw_take[d] = -100;
        aw_beats[d] = 0;
        wr_freed[d] = 0;
        wr_cmd_q[d].delete();
      end
      for (int i = 0; i < NUM_IDS; i++) begin
        rd_owner[i].delete();
        wr_owner[i].delete();
      end
      pins = '{default: '0};
    endfunction

    function bit idle();
      for (int d = 0; d < NUM_DOMAINS; d++) if (!master[d].idle()) return 0;
      return (ar_cur == null) && (aw_cur == null) && (w_cur == null) && (w_order.size() == 0);
    endfunction

    function string state_text();
      int unsigned queued;
      queued = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) queued += master[d].rd_q.size() + master[d].wr_q.size();
      return $sformatf(
          "fabric: %0d bursts queued, AR %s, AW %s, W %s, %0d bursts in W order",
          queued,
          (ar_cur == null) ? "idle" : "held",
          (aw_cur == null) ? "idle" : "held",
          (w_cur == null) ? "idle" : "held",
          w_order.size()
      );
    endfunction

    local function int pick_domain(bit is_write, logic [NUM_DOMAINS-1:0] full);
      int unsigned start;
      start = is_write ? aw_next : ar_next;
      for (int i = 0; i < NUM_DOMAINS; i++) begin
        int unsigned  d;
        tb_axi_master m;
        d = (start + i) % NUM_DOMAINS;
        m = master[d];
        if (is_write) begin
          if (m.wr_q.size() == 0) continue;
          if (m.wr_hold_until > now) continue;
          if ((m.wr_limit != 0) && (m.wr_outstanding >= m.wr_limit)) continue;
        end else begin
          if (m.rd_q.size() == 0) continue;
          if (m.rd_hold_until > now) continue;
          if ((m.rd_limit != 0) && (m.rd_outstanding >= m.rd_limit)) continue;
        end
        if (honour_full && full[d]) begin
          full_holds++;
          continue;
        end
        return d;
      end
      return -1;
    endfunction

    // Write entries of a domain seen from outside: accepted AW beats less the
    // WR commands charged to it. An entry counts as freed only WR_FREE_DELAY
    // cycles after its WR, which covers the data launch.
    localparam int WR_FREE_DELAY = 10;

    function void note_write_cmd(int unsigned domain, longint signed cycle);
      wr_cmd_q[domain].push_back(cycle);
    endfunction

    // A short AW must be taken when the lagged status was clear and the
    // domain and the write queue both have room by the outside count. Error
    // bursts, whose reservation is not specified, suspend the check.
    local function bit aw_take_allowed(int unsigned d);
      longint unsigned total;
      longint unsigned used;
      if (!honour_full || aw_take_beats == 0) return 0;
      if (aw_cur.beats() > aw_take_beats || aw_cur.special || special_writes != 0) return 0;
      if (now - last_aw_take[d] <= longint'(full_lag) + 1) return 0;
      if (aw_stream_exempt && (streams != 0 || now - stream_end <= 2)) return 0;
      total = 0;
      for (int i = 0; i < NUM_DOMAINS; i++) total += aw_beats[i] - wr_freed[i];
      used = aw_beats[d] - wr_freed[d];
      aw_take_note = $sformatf(
          "domain entries %0d of cap %0d, queue entries %0d, status %b%b%b%b",
          used,
          wr_cap[d],
          total,
          wr_full_hist[3][d],
          wr_full_hist[2][d],
          wr_full_hist[1][d],
          wr_full_hist[0][d]
      );
      return (used + aw_cur.beats() <= wr_cap[d]) && (total + aw_cur.beats() <= WQ_DEPTH);
    endfunction

    // One clock edge: s holds the slave pins sampled at the edge, the result
    // is driven for the next cycle.
    function axi_m2s_t step(axi_s2m_t s, logic [NUM_DOMAINS-1:0] rd_full,
                            logic [NUM_DOMAINS-1:0] wr_full, longint signed cycle);
      logic [NUM_DOMAINS-1:0] rd_seen;
      logic [NUM_DOMAINS-1:0] wr_seen;
      bit w_hold;
      bit stream_ends;
      now = cycle;
      w_hold = pins.wvalid && !s.wready;

      if (flush_req) begin
        do_flush();
        flush_req = 0;
        return pins;
      end

      for (int d = 0; d < NUM_DOMAINS; d++) begin
        while (wr_cmd_q[d].size() != 0 && wr_cmd_q[d][0] + WR_FREE_DELAY <= now) begin
          void'(wr_cmd_q[d].pop_front());
          wr_freed[d]++;
        end
      end

      // Handshakes of the cycle just ended. A long good burst holds off every
      // other good AW from its acceptance until its last W beat.
      stream_ends = pins.wvalid && s.wready && (w_cur != null) && (w_cur == stream_burst) &&
          (w_beat + 1 == w_cur.beats());
      if (pins.arvalid) begin
        if (ar_must_take && !s.arready) begin
          error($sformatf("AR not taken although its domain was not full: %s", ar_cur.describe()));
        end
        ar_must_take = 0;
        if (s.arready) begin
          if (ar_in_window) ar_window_takes++;
          rd_owner[ar_cur.id].push_back(ar_cur.domain);
          ar_cur = null;
        end
      end
      if (pins.awvalid) begin
        if (aw_must_take && !s.awready) begin
          error($sformatf(
                "AW not taken although its domain was not full: %s (%s)",
                aw_cur.describe(),
                aw_take_note
                ));
        end
        aw_must_take = 0;
        if (s.awready) begin
          if (stream_burst != null && !stream_ends && !aw_cur.special) begin
            error($sformatf("AW accepted while a long write burst streams: %s behind %s",
                            aw_cur.describe(), stream_burst.describe()));
          end
          if (!aw_cur.special && (aw_cur.beats() > stream_cap[aw_cur.domain] ||
                                  aw_cur.beats() > WQ_DEPTH)) begin
            stream_burst = aw_cur;
            stream_count++;
          end
          // The controller decides at the handshake, under the write cap live
          // then, whether a burst streams, so an AW that waits across an apply
          // can become a stream. Around an apply wr_cap holds the smaller of
          // the old and new caps, so every burst that may stream is counted.
          if (!aw_cur.special && (aw_cur.beats() > wr_cap[aw_cur.domain] ||
                                  aw_cur.beats() > WQ_DEPTH)) begin
            aw_cur.stream = 1;
            streams++;
          end
          if (aw_in_window) aw_window_takes++;
          wr_owner[aw_cur.id].push_back(aw_cur);
          last_aw_take[aw_cur.domain] = now;
          if (!aw_cur.special) aw_beats[aw_cur.domain] += aw_cur.beats();
          aw_cur.aw_done = 1;
          aw_cur = null;
        end
      end
      if (stream_ends) stream_burst = null;
      if (pins.wvalid && s.wready) begin
        w_beat++;
        if (w_beat == w_cur.beats() && w_cur.stream) begin
          streams--;
          stream_end = now;
        end
        if (w_beat == w_cur.beats()) begin
          w_cur  = null;
          w_beat = 0;
        end
      end
      if (s.rvalid && pins.rready && s.rlast && (rd_owner[s.rid].size() != 0)) begin
        int unsigned d;
        d = rd_owner[s.rid].pop_front();
        if (master[d].rd_outstanding != 0) master[d].rd_outstanding--;
      end
      if (s.bvalid && pins.bready && (wr_owner[s.bid].size() != 0)) begin
        tb_axi_burst b;
        b = wr_owner[s.bid].pop_front();
        if (master[b.domain].wr_outstanding != 0) master[b.domain].wr_outstanding--;
        if (b.special && special_writes != 0) special_writes--;
      end

      // Domain status as an upstream regulator sees it
      for (int i = 3; i > 0; i--) begin
        rd_full_hist[i] = rd_full_hist[i-1];
        wr_full_hist[i] = wr_full_hist[i-1];
      end
      rd_full_hist[0] = rd_full;
      wr_full_hist[0] = wr_full;
      rd_seen = rd_full_hist[full_lag-1];
      wr_seen = wr_full_hist[full_lag-1];

      // Read address
      if ((ar_cur == null) && !rng.chance(ar_idle_pct)) begin
        int d;
        d = pick_domain(0, rd_seen);
        if (d >= 0) begin
          ar_cur = master[d].take(1'b0, now);
          ar_must_take = honour_full && check_ar_take;
          ar_in_window = rd_full_hist[0][d];
          ar_next = (d + 1) % NUM_DOMAINS;
        end
      end
      pins.arvalid = (ar_cur != null);
      if (ar_cur != null) begin
        pins.arid = ar_cur.id;
        pins.araddr = ar_cur.addr;
        pins.arlen = ar_cur.len;
        pins.arsize = ar_cur.size;
        pins.arburst = ar_cur.burst;
        pins.arlock = ar_cur.lock;
        pins.aruser = ar_cur.domain;
      end

      // Write address, which also fixes the W order
      if ((aw_cur == null) && !rng.chance(aw_idle_pct)) begin
        int d;
        d = pick_domain(1, wr_seen);
        if (d >= 0) begin
          aw_cur = master[d].take(1'b1, now);
          aw_cur.special = burst_resp(aw_cur.addr, aw_cur.len, aw_cur.size, aw_cur.burst,
                                      dom_enabled[d]) != RESP_SET_OKAY;
          aw_must_take = aw_take_allowed(d);
          aw_in_window = wr_full_hist[0][d];
          if (aw_cur.special) special_writes++;
          aw_next = (d + 1) % NUM_DOMAINS;
          w_order.push_back(aw_cur);
        end
      end
      pins.awvalid = (aw_cur != null);
      if (aw_cur != null) begin
        pins.awid = aw_cur.id;
        pins.awaddr = aw_cur.addr;
        pins.awlen = aw_cur.len;
        pins.awsize = aw_cur.size;
        pins.awburst = aw_cur.burst;
        pins.awlock = aw_cur.lock;
        pins.awuser = aw_cur.domain;
      end

      // Write data in AW order; a beat once shown is held until taken
      if ((w_cur == null) && (w_order.size() != 0)) begin
        if (w_with_aw || w_order[0].aw_done) begin
          w_cur  = w_order.pop_front();
          w_beat = 0;
        end
      end
      if (w_cur == null) pins.wvalid = 0;
      else if (!w_hold) pins.wvalid = !rng.chance(w_idle_pct);
      if (w_cur != null) begin
        pins.wdata = w_cur.wdata[w_beat];
        pins.wstrb = w_cur.wstrb[w_beat];
        pins.wlast = (w_beat == w_cur.beats() - 1);
      end

      pins.rready = rng.chance(rready_pct);
      pins.bready = rng.chance(bready_pct);
      return pins;
    endfunction
  endclass

endpackage
