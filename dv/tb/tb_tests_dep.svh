// =============================================================================
// tb_tests_dep.svh : held requests with two dependants
// =============================================================================

// =============================================================================
// Request arrivals and column commands
// =============================================================================
// A read arrives at its AR handshake and a write at its W beat. Each column
// command with a trace domain is matched to the oldest arrival of its domain,
// kind and block. The tests send single-beat bursts only.
typedef struct {
  longint signed arrival;
  longint signed served;
  int unsigned   domain;
  bit            is_write;
  block_t        block;
} dep_req_t;

dep_req_t dep_reqs[$];
block_t   dep_aw_block [$];
int       dep_aw_domain[$];

always @(posedge clk) begin
  if (!rst_n) begin
    dep_reqs.delete();
    dep_aw_block.delete();
    dep_aw_domain.delete();
  end else begin
    dep_req_t r;
    if (axi_awvalid && axi_awready) begin
      dep_aw_block.push_back(block_of(axi_awaddr));
      dep_aw_domain.push_back(int'(axi_awuser));
    end
    if (axi_wvalid && axi_wready && dep_aw_block.size() != 0) begin
      r.arrival  = cycle;
      r.served   = -1;
      r.domain   = dep_aw_domain.pop_front();
      r.is_write = 1;
      r.block    = dep_aw_block.pop_front();
      dep_reqs.push_back(r);
    end
    if (axi_arvalid && axi_arready) begin
      r.arrival  = cycle;
      r.served   = -1;
      r.domain   = int'(axi_aruser);
      r.is_write = 0;
      r.block    = block_of(axi_araddr);
      dep_reqs.push_back(r);
    end
    if (cmd0_valid && is_col_cmd(cmd_e'(cmd0_type)) && cmd0_trace_valid) begin
      block_t block;
      bit     is_write;
      block    = {model.open_row[{cmd0_rank, cmd0_bg, cmd0_ba}], cmd0_rank, cmd0_ba,
                  cmd0_col[9:4], cmd0_bg};
      is_write = is_write_cmd(cmd_e'(cmd0_type));
      foreach (dep_reqs[i]) begin
        if (dep_reqs[i].served < 0 && dep_reqs[i].domain == int'(cmd0_trace_domain) &&
            dep_reqs[i].is_write == is_write && dep_reqs[i].block == block) begin
          dep_reqs[i].served = cycle;
          break;
        end
      end
    end
  end
end

// =============================================================================
// Dependant rule
// =============================================================================
// Pair charged for the ACT of a request whose own pair is held, from its
// candidates in queue order and whether each candidate's pair is held when
// it is considered. A candidate replaces the dependant only when the
// dependant's pair is held and its own is not. Returns -1 when the request
// stays held.
function automatic int dep_charged_pair(int unsigned own, bit own_held, int unsigned cand_domain[$],
                                        bit cand_held[$]);
  int dependant;
  bit dependant_held;
  if (!own_held) return int'(own);
  dependant      = -1;
  dependant_held = 0;
  foreach (cand_domain[i]) begin
    if (cand_domain[i] == own) continue;
    if (dependant < 0 || (dependant_held && !cand_held[i] && int'(cand_domain[i]) != dependant))
    begin
      dependant      = int'(cand_domain[i]);
      dependant_held = cand_held[i];
    end
  end
  return (dependant >= 0 && !dependant_held) ? dependant : -1;
endfunction

// =============================================================================
// Tests
// =============================================================================
class dep_tests;
  iso_tests iso;

  function new();
    iso = new();
  endfunction

  task send_at(longint signed at, int unsigned domain, bit is_write, addr_t addr, int unsigned id);
    if (is_write) iso.iso_write_at(at, domain, addr, id);
    else iso.iso_read_at(at, domain, addr, id);
  endtask

  function int find_req(int unsigned domain, bit is_write, addr_t addr, longint signed from);
    foreach (dep_reqs[i]) begin
      if (dep_reqs[i].arrival >= from && dep_reqs[i].domain == domain &&
          dep_reqs[i].is_write == is_write && dep_reqs[i].block == block_of(addr))
        return i;
    end
    return -1;
  endfunction

  function bit served(int unsigned domain, bit is_write, addr_t addr, longint signed from);
    int i;
    i = find_req(domain, is_write, addr, from);
    return i >= 0 && dep_reqs[i].served >= 0;
  endfunction

  // ---------------------------------------------------------------------------
  // dep_first_held, dep_second_held: a held request with two dependants
  // ---------------------------------------------------------------------------
  // Domain 0 (budget 1) spends its ACT on bank X and then sends request R to
  // block Y in another row of X, so R is held. Domains 1 and 2 then send
  // requests to Y, which are linked behind R. In dep_first_held the first of
  // them belongs to a domain whose pair on X is at its budget of 1 and the
  // second to a domain with a budget of 2. R stays held until the second
  // arrives, and then activates on the second one's pair. In dep_second_held
  // the budgets are swapped and the two arrive two cycles apart, so R
  // activates on the first one's pair and the second is a row hit.
  //
  // The ACT of Y must name the pair that the dependant rule gives, both
  // dependants must be served within their starvation bound, and the ACT
  // must count against that pair: the domain with the budget of 2 then has
  // one ACT left on X, and its third row of X waits for the next boundary.
  // With +DEP_MIXED R and the second request are writes and the first is a
  // read.
  task t_two_dependants(bit first_held);
    localparam longint REFI = 8000;
    string         name;
    int unsigned   bank;
    int unsigned   held_dom;
    int unsigned   free_dom;
    bit            mixed;
    bit            kind         [3];
    addr_t         shared;
    longint signed start;
    longint signed boundary;
    longint signed sent_r;
    longint signed sent_first;
    longint signed sent_second;
    longint signed arrive;
    int            index;
    int            charged;
    int unsigned   cand_domain  [$];
    bit            cand_held    [$];
    longint signed probe_from;
    longint unsigned value;
    longint signed setup;
    longint unsigned acts_expected [3];
    longint unsigned bytes_expected[3];

    name     = first_held ? "dep_first_held" : "dep_second_held";
    mixed    = $test$plusargs("DEP_MIXED");
    kind     = mixed ? '{1, 0, 1} : '{0, 0, 0};
    held_dom = first_held ? 1 : 2;
    free_dom = first_held ? 2 : 1;

    cfg_refresh        = 0;
    cfg_budget[0]      = 8'd1;
    cfg_budget[held_dom] = 8'd1;
    cfg_budget[free_dom] = 8'd2;
    cfg_starve[1]      = 16'd128;
    cfg_starve[2]      = 16'd128;
    cfg_timing.t_refi  = 16'(REFI);
    watchdog_limit     = 60000;
    power_on();
    dut_setup();
    for (int d = 0; d < 3; d++) begin
      perf_budget_limit[d] = cfg_budget[d];
      iso_budget_limit[d]  = cfg_budget[d];
    end
    bank   = int'({1'b0, 3'd5, 2'd2});
    shared = make_addr(0, 5, 2, 301, 9);

    // Pairs at their budget present their requests anyway
    fabric.honour_full = 0;
    start = next_boundary();
    boundary = start + REFI;

    // Budget spent
    test_phase = "budget spent";
    iso.iso_read_at(start + 20, 0, make_addr(0, 5, 2, 300, 0), 1);
    iso.iso_wait_act(bank, 16'd300, start, 200, index);
    check(index >= 0 && iso_acts[index].domain == 0, "domain 0 did not spend its ACT on bank X");
    iso.iso_read_at(cycle + 10, held_dom, make_addr(0, 5, 2, 302, 0), 16 * held_dom + 1);
    iso.iso_wait_act(bank, 16'd302, start, 200, index);
    check(index >= 0 && iso_acts[index].domain == held_dom, $sformatf(
          "domain %0d did not spend its ACT on bank X", held_dom));
    clocks(60);

    // R is held with no dependant
    test_phase = "held request";
    sent_r = cycle + 1;
    send_at(sent_r, 0, kind[0], shared, 2);
    clocks(30);
    check(iso.iso_find_act(bank, 16'd301, sent_r) < 0, $sformatf(
          "%s: block Y was activated while R had no dependant", name));

    // Two dependants, 40 cycles apart when the first is held, two otherwise
    test_phase = "dependants";
    sent_first = cycle + 1;
    send_at(sent_first, 1, kind[1], shared, 18);
    sent_second = sent_first + (first_held ? 40 : 2);
    send_at(sent_second, 2, kind[2], shared, 34);
    if (first_held) begin
      index = iso.iso_find_act(bank, 16'd301, sent_r);
      check(index < 0 || iso_acts[index].cycle > sent_second, $sformatf(
            "%s: block Y was activated in cycle %0d while R and its only dependant were held",
            name, (index >= 0) ? iso_acts[index].cycle : 0));
    end

    // Rule prediction, from the pair states when each candidate is considered
    cand_domain = '{1, 2};
    cand_held   = '{held_dom == 1, held_dom == 2};
    charged     = dep_charged_pair(0, 1, cand_domain, cand_held);
    iso.iso_wait_act(bank, 16'd301, sent_r, longint'(perf_bound(1)) + 200, index);
    check(index >= 0, $sformatf("%s: block Y was not activated within %0d cycles", name,
                                perf_bound(1) + 200));
    if (index >= 0) begin
      arrive = -1;
      if (find_req(2, kind[2], shared, sent_r) >= 0)
        arrive = dep_reqs[find_req(2, kind[2], shared, sent_r)].arrival;
      $display("%s: ACT of block Y in cycle %0d (second dependant arrived in %0d), trace domain %0d, expected %0d",
               name, iso_acts[index].cycle, arrive, iso_acts[index].domain, charged);
      check(int'(iso_acts[index].domain) == charged, $sformatf(
            "%s: ACT of block Y: expected trace domain %0d, seen %0d", name, charged,
            iso_acts[index].domain));
      check(iso_acts[index].cycle < boundary - ISO_IN_FLIGHT, $sformatf(
            "%s: ACT of block Y waited for the interval boundary in cycle %0d", name, boundary));
    end
    // A write is answered before its column command, so the wait is for the
    // three column commands
    while (cycle < boundary + 2000 && !(served(0, kind[0], shared, sent_r) &&
                                       served(1, kind[1], shared, sent_r) &&
                                       served(2, kind[2], shared, sent_r)))
      @(posedge clk);
    wait_quiet(longint'(boundary - cycle) + 2000);

    // Each dependant within its bound, R reported
    for (int d = 0; d < 3; d++) begin
      int i;
      i = find_req(d, kind[d], shared, sent_r);
      check(i >= 0 && dep_reqs[i].served >= 0, $sformatf(
            "%s: the request of domain %0d to block Y was not seen served", name, d));
      if (i < 0 || dep_reqs[i].served < 0) continue;
      $display("%s: domain %0d %s to block Y arrived in cycle %0d, served in %0d, wait %0d%s",
               name, d, kind[d] ? "write" : "read", dep_reqs[i].arrival, dep_reqs[i].served,
               dep_reqs[i].served - dep_reqs[i].arrival,
               (d == 0) ? "" : $sformatf(" (bound %0d)", perf_bound(d)));
      if (d != 0) begin
        check(dep_reqs[i].served - dep_reqs[i].arrival <= longint'(perf_bound(d)), $sformatf(
              "%s: dependant of domain %0d: expected served within %0d cycles, seen %0d", name, d,
              perf_bound(d), dep_reqs[i].served - dep_reqs[i].arrival));
      end
    end

    // The ACT counted against the charged pair: one more ACT fits, the next
    // waits for the boundary
    test_phase = "budget probe";
    probe_from = cycle;
    iso.iso_read_at(cycle + 1, free_dom, make_addr(0, 5, 2, 303, 0), 16 * free_dom + 2);
    iso.iso_wait_act(bank, 16'd303, probe_from, 400, index);
    check(index >= 0 && iso_acts[index].domain == free_dom &&
          iso_acts[index].cycle < boundary - ISO_IN_FLIGHT, $sformatf(
          "%s: domain %0d: expected its second ACT on bank X before the boundary", name,
          free_dom));
    clocks(40);
    probe_from = cycle;
    iso.iso_read_at(cycle + 1, free_dom, make_addr(0, 5, 2, 304, 0), 16 * free_dom + 3);
    iso.iso_wait_act(bank, 16'd304, probe_from, boundary - probe_from + 400, index);
    check(index >= 0, $sformatf("%s: domain %0d: its third row of bank X was not activated", name,
                                free_dom));
    if (index >= 0) begin
      $display("%s: third ACT of domain %0d on bank X in cycle %0d, boundary %0d", name, free_dom,
               iso_acts[index].cycle, boundary);
      check(iso_acts[index].cycle >= boundary - ISO_IN_FLIGHT, $sformatf(
            "%s: domain %0d: third ACT on bank X in cycle %0d, expected it held until the boundary in cycle %0d",
            name, free_dom, iso_acts[index].cycle, boundary));
    end
    wait_quiet();

    // Counters from the traffic and the rule, not from the trace
    acts_expected[0]         = 1;
    acts_expected[held_dom]  = 1;
    acts_expected[free_dom]  = 2;
    if (charged >= 0) acts_expected[charged]++;
    for (int d = 0; d < 3; d++) bytes_expected[d] = 2 * BLOCK_BYTES;
    bytes_expected[free_dom] += BLOCK_BYTES;
    for (int d = 0; d < 3; d++) begin
      counter_read(cnt_reg(d, CNT_ACT), value, setup);
      check_exact($sformatf("ACT[%0d] by the dependant rule", d), value, acts_expected[d]);
      counter_read(cnt_reg(d, CNT_BYTES), value, setup);
      check_exact($sformatf("BYTES[%0d] by the requests sent", d), value, bytes_expected[d]);
    end
  endtask

  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "dep_first_held":  t_two_dependants(1);
      "dep_second_held": t_two_dependants(0);
      default:           handled = 1'b0;
    endcase
  endtask

endclass

task automatic run_dep_test(string name, output bit handled);
  dep_tests tests;
  tests = new();
  tests.run(name, handled);
endtask
