# Hazelton-DMC

Hazelton-DMC is a DDR5 subchannel memory controller for multi-tenant servers. It takes 512-bit AXI4
traffic tagged with one of 16 isolation domains, schedules it onto a decoded two-slot DDR5 command
interface for two ranks of 32 banks, and moves data over a DFI-style 1:8 interface at 350 MHz on
ASAP7. It supports Per-Row Activation Counting with Alert Back-Off handling, a periodic RFM mode on
a fixed grid, and per-domain accounting, bandwidth shares and activation budgets.

```
 AXI4 ──► hz_axi_front ──► hz_req_queue ──► hz_sched ──► hz_dfi_if ──► command slots 0/1
   ▲        │  ▲ WDB          │ RQ 64/WQ 32    ▲ ▲  stage1/stage2 │ issued cmd bus ──┐
   │        │  │              ▼                │ │               ├─► DFI wrdata     │
   └── R/B ◄┘  └── RDB ◄──────────── DFI rddata ◄┘ │               └◄─ DFI rddata     │
                                 hz_bank_timing ◄──┼──────────────── issued cmd bus ◄┘
 i_alert_n ─► hz_sync ─► hz_prac ──► hz_refresh (maintenance sequencers) ──► row slot
 APB4 ──► hz_csr ──► configuration, shadow/apply, per-domain counters
```

## Features

- AXI4 slave with INCR, WRAP and FIXED bursts up to 256 beats, narrow transfers, DECERR and SLVERR
  decode, four AR slots per domain, eight AW slots, whole-burst write reservation and domain-full
  status outputs with a stated admission rule.
- 64-entry read queue and 32-entry write queue with per-domain caps, same-block hazard links with
  generation tags, triangular age matrices, per-entry row-hit state, and budget, quota and phase
  throttle bits. A throttled entry with a dependant of another domain activates on that domain's
  budget.
- 64 bank machines with every DDR5 rule of the specification as phase-aware nCK counters,
  cross-rank rules included.
- Two-stage scheduler: row-hit first, oldest first, auto-precharge, read and write drain
  watermarks, weighted per-domain shares, and a starvation threshold per domain with starving
  entries served oldest first across both queues.
- ALERT back-off in demand mode with a programmable stop bound and 1, 2 or 4 RFMab per rank,
  ALERT events charged to the domains of the last eight ACTs, stalls and RFMs charged through
  per-bank heavy-hitter tables, and per-(domain, bank) activation budgets exact across interval
  boundaries.
- Periodic RFM mode on a fixed grid with per-domain quotas of ACTs per bank and RFM period,
  rotation phases, a total cap per bank as the DRAM safety bound, a staged quiet window, and
  mode changes at the safe point with ALERT pending.
- REFab and REFsb refresh with postponement and pull-in, opened rows served before a refresh
  precharges, post-reset quiet time and PREA.
- APB4 register file with shadow registers applied at the refresh-interval boundary, sticky
  status and 64-bit per-domain and global counters with stated update cycles, and a C header in
  `sw/`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file list `rtl/hz_ddr5_mc.f`, lint waivers `rtl/hz_lint.vlt` |
| `dv/` | unit testbenches, top-level testbench, DDR5 subchannel model, mutants, known issues |
| `doc/` | interface specification, scheduler, maintenance, models, formal, synthesis, review record |
| `formal/` | SymbiYosys harnesses and proofs |
| `model/` | Murphi models of the messages and the scheduler pipeline |
| `syn/` | OpenROAD flow configuration, constraints and macro simulation models for ASAP7 |
| `sw/` | C register header |

## Running

The checks use Verilator, slang, Yosys, SymbiYosys, Rumur and the OpenROAD flow scripts.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration: no latch, logic loop, undriven or multiply driven net |
| `make test` | unit tests and top-level tests on fixed seeds, with the closing count |
| `make coverage` | line and branch coverage of `rtl/` from the last `make test`, at least 90 percent each, and the cover points of `dv/cov/` |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy |
| `make formal` | SymbiYosys proofs at the small sizes and the harness simulations |
| `make model` | Murphi models (outside CI) |
| `make synth` | full-size synthesis and slow-corner timing (outside CI) |
| `make pnr` | layout of the small build, its sign-off checks and the netlist simulations (outside CI) |

The test binaries are built with coverage, so `make coverage` reads the data of the preceding
`make test` and runs it first only when there is none. `COVERAGE=0` builds them without it.
The build define `HZ_REDUCED` selects the small sizes of `hz_pkg` (8 domains, 2 bank groups of
2 banks per rank, 16 read and 8 write entries), which `make formal` and `make pnr` use.

CI runs `bash .ci/run`, which installs the Debian packages it needs, starts `make formal` in the
background and then calls `make lint`, `make elab`, `make test`, `make coverage` and
`make mutants`.

## Measured results

The figures below were measured by the top-level tests of `make test` named in the table, on the
merged design of this revision, and by the runs named in the last rows, against the targets of the
requirements.

| Measure | Target | Measured | Test or target |
|---|---|---|---|
| Data-bus utilization, random 64-byte reads from four domains | at least 0.70 | 0.870 and 0.867 | `util_random4` seeds 1, 2 |
| Row hits across bank groups | one column command and one R beat per cycle | 1.00 | `throughput` |
| Other domains' bandwidth under a single-row hammer by single reads, threshold 64, 350 ns RFM, budget 16, equal weights | at least 0.85 of their bandwidth with the attacker idle | 0.896 | `hammer_budget` seed 1 |
| The same with a throttled burst attacker (multi-beat reads and writes) of weight 1 against 8 for each victim | at least 0.85 of their bandwidth with the attacker idle | 0.865 | `hammer_budget` seed 2 |
| The same with the burst attacker at equal weights (reported only) | none | 0.791 | `hammer_budget` seed 3 |
| The same without a budget (reported only) | none | 0.857 single reads, 0.801 bursts | `hammer_nobudget` seeds 1, 2 |
| The attacker's requests spread over rows and banks instead (reported only) | none | 0.912 single reads, 0.930 bursts at weight 1 against 8, 0.834 bursts at equal weights | `hammer_spread` seeds 1 to 3 |
| Share of two backlogged domains with weights 3:1 and a blocked write | 2.7 to 3.3 | 2.911 | `shares_3to1` |
| Worst wait of a row-miss reader with threshold 256 beside row-hit streams | within its bound of 4417 unblocked cycles | 313 to 332 cycles | `starve_rowhit` seeds 1 to 6 |
| Write bandwidth of a domain streaming writes at its write cap beside three random readers (reported only) | none | 0.026 and 0.027 of the bus, W stalled 71 and 73 cycles after its AW was taken | `write_stream` seeds 1, 2 |
| Worst write wait of that domain | below its threshold of 1024, at most 512 in the test | 384 and 497 cycles | `write_stream` seeds 1, 2 |
| First RFM after ALERT in demand mode, stop bound 34, per rank | at most 63 cycles | 62 | `maint_sb_bound` |
| Periodic RFM cycles with and without an attacker, with quotas, and with an ALERT in periodic mode | identical | identical | `prd_determinism` seeds 1, 2, `prd_quiet_act` |
| A spy's ACT cycles while a victim activates the spy's bank 0, 1, 2 and 5 times per period | identical | identical | `prd_noninterference` |
| Activations per (domain, bank) per interval, ACTs around the boundary included | never above the budget | exact | `budget_word`, `budget_boundary` |
| Full-size synthesis of this revision less its last two timing changes, slow corner, before placement | 2857 ps | not met: worst slack -110.8 ps in `hz_sched` and -30.0 ps in `hz_req_queue`, the other six units +430 ps or more; 609,268 cells | `make synth` |
| Small build (`HZ_REDUCED`) synthesis of the revision before the last quota, scheduler and credit changes, slow corner, before placement | 2857 ps | worst slack +611 ps, 142,307 cells | `make pnr` (synthesis step), timed with `syn/timing.tcl` |
| Small build layout of `hz_refresh`, `hz_prac` and `hz_sched` (earlier revisions): nets routed, router DRC, setup and hold at WC and BC | all routed, none, no negative slack | all routed, 0, WC setup +378.8 ps or more, hold +24.4 ps or more, BC hold +1.0 ps or more (doc/synthesis.rst, section 4.1) | layout steps of `make pnr` with `PNR_UNITS` set to the unit |
| That small build netlist leaving reset from X, control outputs known, and `single_rw` on it | every cycle, pass | known in all 64 cycles checked, pass | `make pnr` (`syn/gate_sim.sh`) |

`make test` of this revision's RTL, in a run of `.ci/run` on a clean clone (51.5 minutes on an
8-core machine shared with layout jobs), gave 517 passed, 0 failed and no known failure (the
closing count of `scripts/summary.py`), `make coverage` on that run gave 98.0 percent of lines and
98.9 percent of branches of `rtl/` with all 42 cover points hit (doc/coverage.rst), `make formal`
passed its 7 tasks, and `make mutants` killed 29 of the 30 planted faults, with M27 surviving and
waived as equivalent (`dv/mutants/waivers.txt`). CI aims at 30 minutes and did not meet that here.

## Known issues

`dv/known_issues.txt` lists no failing test. The items below are weaknesses or faults that no
test of the suite fails on.

- `write_stream` passes with little margin: the worst write wait of seed 2 is 497 cycles where the
  test allows 512 (half the threshold of 1024). It was 291 cycles before the two timing changes of
  this revision (the registered live domains of the write-cap turn debt, which delays the debt by
  one cycle, and the registered run flag of the read split).
- A long write burst (longer than its domain's write cap) that waits for its domain's rotation
  phase in periodic mode holds the AW channel for every domain, up to 2,525 cycles in
  `prd_long_burst`, because AXI write data must follow address order. Only an upstream regulator
  that sends long bursts in phase, or splits them to the write cap, avoids this (doc/interface.rst,
  section 3.4). A stream whose rows close between its beats can also reach its quota and stall in
  mid-burst until its next period in phase.
- The formal starvation property (S4) is proved only on a scheduler harness with one read and one
  write entry in two banks, with a worst case of 26 cycles. The service bound of the scheduler
  specification (section 7.2) gives that harness 22 cycles and a harness with two reads and one
  write 33 cycles, and `abc bmc3` returns waits of 40 cycles on the latter, with the queue's rule
  for urgent writes and the spacing of interval starts assumed (doc/formal.rst, section 4.2). An
  entry that is head first loses the head to older entries with a longer threshold, and in the two
  cycles after each head is served stage 1 picks row commands and the direction without a head.
  The bound does not count these cycles. In that trace a PRE picked while there was no head reaches
  the bus in the cycle in which a read with a row hit becomes the head, and closes its row, which
  section 7.1 of the scheduler specification rules out. That is a scheduler fault and is not fixed.
  With five entries S4 is not decided, and its bound of 60 cycles is checked by simulation only.
- The full-size design is not shown to meet timing. The last `make synth` run failed by -110.8 ps
  in `hz_sched` (live domains into the weight sum of the write-cap turn debt) and by -30.0 ps in
  `hz_req_queue` (the reset input through the read split gating). Both paths were restructured
  after that run, and the restructured RTL has not been synthesized (doc/synthesis.rst, section 2).
- `make pnr` has laid out three of the eight units of the small build to completion, `hz_refresh`,
  `hz_prac` and `hz_sched`, each on an earlier revision. `hz_bank_timing` was stopped after global
  routing, `hz_axi_front` in the hold repair of clock tree synthesis (worst hold -354 ps at the
  write-data pins of its read data buffer macros), `hz_dfi_if` stopped at the hold buffer limit
  of clock tree synthesis (-151 ps after 1,790 buffers), and `hz_req_queue` and `hz_csr` were not
  run. The unit input delays are counted from the ideal clock, so every input-to-register
  path of a unit needs 100 to 190 ps of hold buffers that a whole-chip layout would not need, and
  the repair can reach its buffer limit (doc/synthesis.rst, section 4.1). The netlists of the final
  RTL have not been simulated.
- The dependant of a throttled entry is the first later entry of another domain and is never
  replaced.
- The per-rank ALERT check of the DRAM model takes the first refresh unit of a rank after the
  episode start as forced, because the command bus does not show whether the controller held a
  forced claim (doc/dram_model.rst, section 4.3).
- The top-level testbench and its reference model follow the geometry of `hz_pkg`, so the small
  build runs them, but the performance tests assume the full-size bank count and only `single_rw`
  is run on the small build.
- Two reads of one block are kept in queue order, which the specification allows but does not need.
