# Hazelton-DMC

Hazelton-DMC is a DDR5 subchannel memory controller for multi-tenant servers. It takes 512-bit AXI4
traffic tagged with one of 16 isolation domains, schedules it onto a decoded two-slot DDR5 command
interface for two ranks of 32 banks, and moves data over a DFI-style 1:8 interface at 350 MHz on
ASAP7. It supports Per-Row Activation Counting with Alert Back-Off handling, a periodic RFM mode on
a fixed grid, and per-domain accounting, bandwidth shares and activation budgets.

The following diagram gives the units of the top level `hz_ddr5_mc` and their main connections.

```
            ┌──────────────┐    ┌──────────────┐    ┌──────────┐    ┌───────────┐
 AXI4 ◄────►│ hz_axi_front │◄──►│ hz_req_queue │───►│ hz_sched │───►│ hz_dfi_if │───► command slots 0, 1
            │   WDB, RDB   │    │ RQ 64, WQ 32 │    │ 2 stages │    │           │◄──► DFI-style data
            └──────▲───────┘    └──────┬───────┘    └──────────┘    └─▲───▲───┬─┘
                   │                   └──────── entry fields ────────┘   │   │
                   └────────────── write data and read data ──────────────┘   │
                                                                              │
 issued command bus ◄─────────────────────────────────────────────────────────┘
   ──► hz_req_queue, hz_bank_timing, hz_sched, hz_refresh, hz_prac, hz_csr

 hz_bank_timing ──► bank and rank readiness ──► hz_sched, hz_refresh
 i_alert_n ──► hz_prac (hz_sync) ──► ACT stop ──► hz_sched
                                 ──► RFM requests and periodic slots ──► hz_refresh
                                 ──► budget, quota and phase state ──► hz_req_queue, hz_axi_front
                                 ──► accounting events ──► hz_csr
 hz_refresh ──► maintenance commands ──► hz_dfi_if (slot 1)
            ──► blocks and slot reservation ──► hz_sched
            ──► interval start ──► hz_req_queue, hz_sched, hz_prac, hz_csr
 hz_req_queue ──► pending requests per rank ──► hz_refresh
 APB4 ◄──► hz_csr ──► timing, control and domain configuration ──► every unit
```

## Features

- AXI4 slave with INCR, WRAP and FIXED bursts up to 256 beats, narrow transfers, DECERR and SLVERR
  decode, four AR slots per domain, eight AW slots, whole-burst write reservation and domain-full
  status outputs with a stated admission rule. Write bursts longer than the write cap stream
  through the write queue, and in periodic mode they start only in their domain's phase.
- 64-entry read queue and 32-entry write queue with per-domain caps, same-block hazard links with
  generation tags, triangular age matrices, per-entry row-hit state, and budget, quota and phase
  throttle bits. A throttled entry with a dependant of another domain activates on that domain's
  budget, and a held dependant is replaced by a later one whose pair is free.
- 64 bank machines with every DDR5 rule of the specification as phase-aware nCK counters,
  cross-rank rules included.
- Two-stage scheduler: row-hit first with a cap of 8 hits ahead of a waiting miss, oldest first,
  age order between a domain's reads and writes to one bank, auto-precharge, read and write drain
  watermarks, a read idle time, write-cap turns repaid by a debt scaled by the domains' weights,
  weighted per-domain shares, and a starvation threshold per domain. Starving entries of both
  queues are served one head at a time, each head kept until its column command is granted, with
  the next head found ahead and its row protected in stage 2.
- Decoded two-slot DDR5 command interface, with column commands on slot 0 and row and maintenance
  commands on slot 1, each naming the domain it is charged to. DFI-style 1:8 data interface with
  programmable write data and read enable latencies. Read data with no read outstanding is
  dropped and flagged.
- ALERT back-off in demand mode with a programmable stop bound and 1, 2 or 4 RFMab per rank,
  ALERT events charged to the domains of the last eight ACTs, stalls and RFMs charged through
  per-bank heavy-hitter tables, and per-(domain, bank) activation budgets exact across interval
  boundaries.
- Periodic RFM mode on a fixed grid with per-domain quotas of ACTs per bank and RFM period,
  rotation phases, a total cap per bank as the DRAM safety bound with a flag for quotas of one
  phase above it, a staged quiet window, and mode changes at the safe point with ALERT pending.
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
| `doc/` | interface specification, scheduler, maintenance, DRAM model, protocol models, formal, coverage, synthesis, review record |
| `formal/` | SymbiYosys harnesses and proofs |
| `model/` | Murphi models of the messages and the scheduler pipeline |
| `syn/` | OpenROAD flow configuration, constraints and macro simulation models for ASAP7 |
| `sw/` | C register header |

## Running

The checks use Verilator, slang, Yosys, SymbiYosys, Rumur, Icarus Verilog and the OpenROAD flow
scripts.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, full size and small build |
| `make elab` | Yosys elaboration: no latch, logic loop, undriven or multiply driven net |
| `make test` | unit tests and top-level tests on fixed seeds, with the closing count |
| `make coverage` | line and branch coverage of `rtl/` from the last `make test`, at least 90 percent each, and the cover points of `dv/cov/` |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy |
| `make formal` | SymbiYosys proofs at the small sizes and the harness simulations |
| `make model` | Murphi models (outside CI) |
| `make synth` | full-size synthesis and slow-corner timing (outside CI) |
| `make pnr` | small build: netlist simulations, placement of the whole build with its clock tree timed at both corners, and layout of each of the eight units with its sign-off checks, one flow at a time (outside CI) |

The test binaries are built with coverage, so `make coverage` reads the data of the preceding
`make test` and runs it first only when there is none. `COVERAGE=0` builds them without it.
The build define `HZ_REDUCED` selects the small sizes of `hz_pkg` (8 domains, 2 bank groups of
2 banks per rank, 16 read and 8 write entries), which `make formal` and `make pnr` use and
`make test` runs for the tests of `dv/tb/small_build.list`.
The small build is over 160,000 cells, above the 40,000 that one layout run can take, so
`make pnr` places it whole with its clock tree, without routing, and lays out each unit of
`hz_ddr5_mc` alone to the routed sign-off checks (Synthesis and timing, section 4). `PNR_JOBS=2`
runs two flows at a time where the machine has more than 24 GB, and `PNR_UNITS` and `PNR_WHOLE=0`
select the runs.

CI runs `bash .ci/run`, which installs the Debian packages it needs, starts `make formal` in the
background and then calls `make lint`, `make elab`, `make test`, `make coverage` and
`make mutants`.

## Measured results

Each row of the following table gives one measured figure, the target of the requirements, the
make target that measured it and the revision it was measured on. The figures of `make test` are
those of the run of `.ci/run` on a clean clone of revision 0b98989, and the run of `.ci/run` on a
clean clone of revision 587732e, whose RTL and tests are those of this revision, printed the same
figure for every row of `make test` seeds in the table. Runs by hand used the simulation binary of `make test`, built without coverage.
Those of `attack_bursts` seeds 1 to 40 used revision 3c548cc, whose RTL differs from this revision
only in the 65 unloaded registers of the quota unit's lag, and gave the same figure on every seed
as revision a46b04d, which lacks the activation lag. The other runs by hand used revision d92b72b,
which lacks the activation lag, the per-rank ALERT check of the DRAM model and the shared wait
check of `write_stream`. Every figure of `make test` in the table is the same on revisions eef0f33
and 0b98989, before and after the activation lag.
Synthesis and layout rows name the revision whose RTL they hold.

| Figure | Value | Target | Make target | Revision |
|---|---|---|---|---|
| Data-bus utilization, random 64-byte reads from four domains | 0.857 and 0.868 | at least 0.70 | `make test`, `util_random4` seeds 1, 2 | 0b98989 |
| Row hits across bank groups | 1.00 column command and 1.00 R beat per cycle | one column command and one R beat per cycle | `make test`, `throughput` | 0b98989 |
| Other domains' bandwidth under a single-row hammer by single reads, threshold 64, 350 ns RFM, budget 16, equal weights | 0.893 | at least 0.85 of their bandwidth with the attacker idle | `make test`, `hammer_budget` seed 1 | 0b98989 |
| The same with a throttled burst attacker (multi-beat reads and writes) of weight 1 against 8 for each victim | 0.859 on seed 2, 0.909 on seed 302, 0.859 to 0.943 on eight further seeds, not met on seed 602 with 0.847 | at least 0.85 of their bandwidth with the attacker idle | `make test`, `hammer_budget` seeds 2, 302; seeds 102 to 1002 of the same run (`+ATTACK=burst +VICTIM_WEIGHT=8`) by hand | 0b98989 |
| The same with the burst attacker at equal weights | not met with 0.827 | at least 0.85 of their bandwidth with the attacker idle | `make test`, `hammer_budget` seed 3 | 0b98989 |
| The same without a budget | 0.867 single reads, not met with 0.827 for bursts | at least 0.85 of their bandwidth with the attacker idle | `make test`, `hammer_nobudget` seeds 1, 2 | 0b98989 |
| The attacker's requests spread over rows and banks instead | 0.921 single reads, 0.925 bursts at weight 1 against 8, 0.853 bursts at equal weights | at least 0.85 of their bandwidth with the attacker idle | `make test`, `hammer_spread` seeds 1 to 3 | 0b98989 |
| The same with an attacker of weight 1 against 8 that keeps many bursts to one row outstanding (FIXED 64-byte and INCR 16-byte beats, reads and writes) | not met: 0.806 to 0.927 on seeds 1 to 40, median 0.861, below 0.85 on 15 of them, lowest 0.806 on seeds 12 and 22 | at least 0.85 of their bandwidth with the attacker idle | `make test`, `attack_bursts` seeds 1, 2, 12, 22; seeds 1 to 40 of the same run by hand | 0b98989; by hand 3c548cc |
| The same with the single-read hammer at equal weights while the attacker keeps eight writes to other rows of its bank queued | 0.927 to 0.938 on seeds 1 to 6 and 0.924 to 0.940 on seeds 7 to 16; with budget 16 for every domain, T_RFM 980 and 16 reads outstanding per victim, 0.936 to 0.949 on seeds 11 to 16 and 0.933 to 0.950 on seeds 21 to 40 | at least 0.85 of their bandwidth with the attacker idle | `make test`, `attack_writes` seeds 1 to 6 and 11 to 16 (`+ATTACK_ALL_BUDGETS`); seeds 7 to 16 and 21 to 40 (`+ATTACK_ALL_BUDGETS`) of the same runs by hand | 0b98989 |
| The same with the attacker's eight writes to new rows of one, two, four or eight banks of the other rank instead | 0.888 and 0.865 at one and two banks, not met with 0.845 and 0.819 at four and eight banks; with victims of weight 8 against 1, 0.936 and 0.854 at four and eight banks, and 0.881 to 0.939 on eight further seeds | at least 0.85 of their bandwidth with the attacker idle | `make test`, `attack_writes_spread` seeds 1, 2, 4, 8, 104, 108; seeds 204 to 504 (four banks) and 208 to 508 (eight banks) with `+VICTIM_WEIGHT=8` by hand | 0b98989 |
| Share of two backlogged domains with weights 3:1 and a blocked write | 2.908 | 2.7 to 3.3 | `make test`, `shares_3to1` seeds 1, 2 | 0b98989 |
| Worst wait of a row-miss reader with threshold 256 beside row-hit streams | 275 to 309 cycles | within its bound of 6533 unblocked cycles (Scheduler, section 7.2) | `make test`, `starve_rowhit` seeds 1 to 6 | 0b98989 |
| Write bandwidth of a domain streaming writes at its write cap beside three random readers (reported only) | 0.027 to 0.029 of the bus, W stalled 73 to 80 cycles after its AW was taken | none | `make test`, `write_stream` seeds 1 to 6 | 0b98989 |
| Worst write wait of that domain | 285 to 380 cycles | below its threshold of 1024, at most 512 in the test | `make test`, `write_stream` seeds 1 to 6 | 0b98989 |
| Worst write wait of a domain at its write cap that writes new rows of banks held open by other domains' read hits | 358 cycles | below its threshold of 1024, at most 512 in the test | `make test`, `write_cap_rowhit` seeds 1, 2 | 0b98989 |
| First RFM after ALERT in demand mode, stop bound 34, per rank | 62 and 61 cycles | at most 63 cycles | `make test`, `maint_sb_bound` seeds 1, 2 | 0b98989 |
| Periodic RFM cycles with and without an attacker, with quotas, and with an ALERT in periodic mode | identical | identical | `make test`, `prd_determinism` seeds 1, 2, `prd_quiet_act`, `quota_determinism` | 0b98989 |
| A spy's ACT cycles while a victim activates the spy's bank 0, 1, 2 and 5 times per period | identical | identical | `make test`, `prd_noninterference` | 0b98989 |
| Activations per (domain, bank) per interval, ACTs around the boundary included | exact | never above the budget | `make test`, `budget_word` seeds 1, 2, `budget_boundary`, `budget_edge_sweep`, `budget_edge_random` seeds 1, 2 | 0b98989 |
| Full-size synthesis, worst slack at the slow corner before placement | +414.5 ps (`hz_axi_front`), every unit non-negative, `hz_sched` +529.6 ps | non-negative at 2857 ps | `make synth` | eb2b72f (final RTL) |
| Full-size synthesis, size | 761,741 cells, 51,269 flip-flops, 23 register-file macros | none | `make synth` | eb2b72f (final RTL) |
| Small build (`HZ_REDUCED`) placed whole with its clock tree, setup and hold at WC and BC with placement parasitics | WC setup +9.3 ps and hold +19.9 ps, BC setup +681.8 ps and hold +5.0 ps, 162,156 cells | no negative slack at 2857 ps | placement step of `make pnr` | eb2b72f (final RTL) |
| Small build netlist leaving reset from X, control outputs known, and `single_rw` on it | known in all 64 cycles checked, pass | every cycle, pass | netlist step of `make pnr` (`syn/gate_sim.sh`) | eb2b72f (final RTL) |
| Small build layout of `hz_axi_front`: nets routed, router DRC, setup and hold at WC and BC | 47,841 of 47,841, 0, WC setup +64.2 ps and hold +23.7 ps, BC setup +740.2 ps and hold +3.9 ps | all routed, none, no negative slack | layout step of `make pnr` with `PNR_UNITS=hz_axi_front` | 2e90fb2, unit RTL as final |
| Small build layout of `hz_refresh`, the same checks | 4,973 of 4,973, 0, WC setup +344.6 ps and hold +17.6 ps, BC setup +1,363.4 ps and hold +4.2 ps | as above | layout step of `make pnr` with `PNR_UNITS=hz_refresh` | eb2b72f (final RTL) |
| Small build layout of `hz_prac`, the same checks | 13,384 of 13,384, 0, WC setup +1,045.6 ps and hold +24.6 ps, BC setup +1,308.3 ps and hold +10.5 ps | as above | layout step of `make pnr` with `PNR_UNITS=hz_prac` | 4e4651a, synthesized unit RTL as final |
| Small build layout of `hz_csr`, the same checks | 28,387 of 28,387, 0, WC setup +696.2 ps and hold +26.5 ps, BC setup +1,363.3 ps and hold +5.5 ps | as above | layout step of `make pnr` with `PNR_UNITS=hz_csr` | 60230b6, unit RTL as final |
| Small build layout of `hz_sched`, the same checks | 18,659 of 18,659, 0, WC setup +277.8 ps and hold +26.7 ps, BC setup +1,309.8 ps and hold +2.6 ps | as above | layout step of `make pnr` with `PNR_UNITS=hz_sched` | 401674b, unit RTL as final |
| Small build layout of `hz_req_queue`, the same checks | 35,875 of 35,875, 0, WC setup +907.8 ps and hold +55.7 ps, BC setup +1,363.7 ps and hold +4.0 ps | as above | layout step of `make pnr` with `PNR_UNITS=hz_req_queue` | 8c69ccd, unit RTL as final |
| Small build layout of `hz_dfi_if`, the same checks | 10,530 of 10,530, 0, WC setup +1,155.0 ps and hold +19.0 ps, BC setup +1,362.3 ps and hold +0.3 ps | as above | layout step of `make pnr` with `PNR_UNITS=hz_dfi_if` | 87e1c12, unit RTL as final |
| Small build layout of `hz_bank_timing`, the same checks, timed again with the current constraints | 17,792 of 17,792, 0, WC setup +830.3 ps and hold +65.6 ps, BC setup +1,583.0 ps and hold +6.1 ps | as above | layout step of `make pnr` with `PNR_UNITS=hz_bank_timing`, then `syn/signoff.tcl` | 586b792, unit RTL as final |

The 350 MHz result of the small build is the placement step: it times the whole build with one
clock tree, so the paths that cross units, such as the read allocation path from `hz_req_queue`
through `hz_axi_front` back into `hz_req_queue`, and hold between units are checked there. The
unit layouts take every port at a fixed budget of 600 ps, which does not add up on such paths, so
they show routing, router DRC and the timing inside each unit, not the clock of the whole block.
The synthesis and layout figures are those of Synthesis and timing, sections 2 and 4.3.
`.ci/run` on a clean clone of revision 587732e took 26.3 minutes of wall time on an 8-core machine
with no other work beside it, within the CI aim of 30 minutes. `make formal` runs in the background
from the start and ends last, because `sched:wait3_cover` alone took 1,438 s in that run. The
following table gives each stage as `.ci/run` printed it.

| Stage | Wall time | Result |
|---|---|---|
| `make lint` | 28 s | pass, full size and small build |
| `make elab` | 25 s | pass |
| `make test` | 12.7 min | 725 passed, 0 failed, 4 known failures (the closing count of `scripts/summary.py`) |
| `make coverage` | 15 s | 99.0 percent of lines (592 of 598) and 98.7 percent of branches (784 of 794) of `rtl/`, all 42 cover points hit (Coverage, section 4) |
| `make mutants` | 9.5 min | 29 of the 30 planted faults killed, M27 survived and waived as equivalent (`dv/mutants/waivers.txt`) |
| `make formal` (in the background from the start) | 26.3 min or less | 9 tasks and simulations passed, `sched:head` and `sched:wait3_cover` failed and are known issues |

## Known issues

`dv/known_issues.txt` lists the failures that do not fail CI, each by its run and its message,
and the first three items below are those. The other items are weaknesses or faults that no check
of the suite fails on.

- `sched:wait3_cover` of `make formal` does not reach a wait one cycle short of the S4 bound (56
  cycles on two reads and one write) within depth 64, so that bound is not shown to be tight. The
  longest wait found within depth 58 is 41 cycles, because the worst delays of every head need more
  live entries than that harness holds. S4 is proved without a depth on one read and one write
  (bound 38) and checked by BMC to depth 64 on two reads and one write (bound 56), which reaches
  every wait up to the bound that starts within the first 8 cycles after reset (Formal
  verification, section 4.2). S4 on the default harness of three reads and two writes (bound 92)
  is not decided.
- `sched:head` of `make formal` finds a write head of the default harness granted in its 19th
  cooperative cycle, one past the per-entry term of 18, because an older starving write to its
  bank and row takes the column slot and stage 1 then holds the head's write for three cycles. The
  bound charges these cycles to the older write (Scheduler, section 7.2), and `sched:head_charge`
  checks every head with that charge to depth 30. The per-entry DRAM terms of the full-size bound
  rest on that argument and on `a_starve_bound` in simulation, not on a proof.
- The other domains keep less than the target of 0.85 of their unattacked bandwidth in the
  following hammer runs (Measured results). `attack_writes_spread` seeds 4 and 8 and
  `attack_bursts` seeds 12 and 22 fail `make test` and are listed in `dv/known_issues.txt`. `hammer_budget` seed 3 and `hammer_nobudget` seed 2
  print their figure without the target check, as runs that the specification only reports, and
  `hammer_budget` seed 602 fails when run by hand.

  | Attacker | Kept | Run |
  |---|---|---|
  | Single reads at equal weights, budget 16, with eight writes to new rows of four or eight banks of the other rank queued | 0.845 and 0.819 | `make test`, `attack_writes_spread` seeds 4, 8 |
  | Many bursts to one row outstanding, weight 1 against 8, budget 16 | 0.806 to 0.927 on seeds 1 to 40, below 0.85 on 15 of them | `make test`, `attack_bursts` seeds 12, 22 (0.806 each); the other seeds by hand |
  | Bursts, weight 1 against 8, budget 16 | 0.847 | `hammer_budget` seed 602 with `+DRAM_ALERT_TH=64 +DRAM_TRFM_NS=350 +ATTACK=burst +VICTIM_WEIGHT=8`, outside `make test` |
  | Bursts, equal weights, budget 16 | 0.827 | `make test`, `hammer_budget` seed 3 |
  | Bursts, no budget | 0.827 | `make test`, `hammer_nobudget` seed 2 |

  Against the spread writes the other domains lose the attacker's own write data (0.013 and 0.028
  of the bus), one write-cap turn per trigger gap with its two turnarounds (1,589 and 1,282 idle
  cycles in direction switches in the window of 21,840), and four ALERT episodes. At equal weights
  the attacker's share is a quarter of the bus, and its writes and turns stay well inside it
  (Scheduler, sections 5 and 6). With victims of weight 8 against the attacker's 1, as the
  specification runs the burst attacker, the debt spaces the turns further apart, and the same
  attacker leaves them 0.854 to 0.939 on ten seeds (Measured results).

  Against the bursts to one row the attacker costs the other domains 0.12 of the bus on every
  seed (standard deviation 0.007). Its own data beats take 0.071, which is 9.2 percent of the
  column commands against a weight share of 4 percent, because the column pick is work conserving
  and the attacker's open row nearly always has a hit. Its 44 write-cap turns per window take
  0.023 in direction switches, its one or two ALERT episodes 0.008 and other idle time 0.019. With
  the same number of refreshes in both windows this leaves the victims 0.855 on average, 0.830 to
  0.877. The rest of the spread is refresh. While the readers are backlogged on both ranks,
  refresh runs in trains of 17 or 18 REFab every 9 to 12 intervals, as one rank reaches its
  postponement limit and the other pulls in, so a window of 16 intervals holds 18 to 42 REFab and
  each costs the readers about 0.0026 of the bus. Seeds 12 and 22 have 20 REFab in the
  unattacked window and 35 and 30 in the attacked one. The test prints both counts.
- A starving head is kept until its column command is granted, so an older entry that starts
  starving while a head is held waits for that head. Service among starving entries is in the
  order in which they are seen starving, not strictly oldest first.
- A long write burst (longer than its domain's write cap) that waits for its domain's rotation
  phase in periodic mode holds the AW channel for every domain, up to 2,525 cycles in
  `prd_long_burst`, because AXI write data must follow address order. Only an upstream regulator
  that sends long bursts in phase, or splits them to the write cap, avoids this (Hazelton-DMC
  interface specification, section 3.4). A stream whose rows close between its beats can also
  reach its quota and stall in mid-burst until its next period in phase.
- About half of the writer's ACTs in `write_stream` close unused, and 624 and 653 of the attacker's
  ACTs in `attack_writes_spread` seeds 4 and 8. A row that a write opens in read mode is not kept
  open by its hit, because only hits of the current direction protect a row, so a read miss can
  close it before the write's turn (Scheduler, sections 3.1 and 5). Each such ACT counts against
  the writer's budget and the row's PRAC count.
- A candidate dependant that is passed over is never recalled. When the first later request of
  another domain has a free pair, a second one is dropped, and if the first one's pair is held
  later the request waits for another candidate or a released pair (Hazelton-DMC interface
  specification, section 3.5).
- No complete `make pnr` of one revision has been run. The whole small build and the layouts of
  `hz_axi_front` and `hz_refresh` were run on the final RTL, and the other six units keep their
  layouts of earlier revisions with the same unit RTL (Synthesis and timing, section 4.3). The
  layout of `hz_axi_front` was run with `-allow_congestion` still among its global routing
  arguments, which acts only on overflows and met none, and was not run again after that option
  was removed. One flow at a time, as `make pnr` runs by default, was not timed end to end. The
  placed whole build ends with +9.3 ps of setup at WC, on the AW decision from `i_axi_awlen` to
  `o_axi_awready`, `hz_dfi_if` with +0.3 ps of hold at BC, `hz_sched` with +2.6 ps and
  `hz_axi_front` with +3.9 ps.
- In periodic mode a scheduled REFab waits while the other rank is in a refresh. The first
  scheduled REFab of rank 0 after a switch to periodic mode can therefore wait for a demand
  refresh of rank 1 decided before the switch, so its cycle depends on traffic and PRD_LATE is not
  set, when floor(tREFI / 8) + 1 is shorter than that refresh's window (tREFI below 824 nCK at
  the default timing, Refresh, RFM and ALERT Back-Off, section 6.1). No test reaches this case.
- The least P and tREFI of section 6.1 of Refresh, RFM and ALERT Back-Off (732 cycles at the
  default timing with four RFMs) are a sufficient bound, not the exact limit. The top-level
  `maint_prd_ref_window` seed 1 and `maint_prd_ref_reenable` run the grid of tREFI 682 with four
  RFMs, below it, and pass.
- The model of scheduled commands in the `hz_refresh` unit testbench orders an RFMab slot before a
  REFab slot of the same rank in the same cycle, while the design and section 6.1 issue the REFab
  first. No listed unit test has such a pair.
- The ALERT-to-RFM rules of Refresh, RFM and ALERT Back-Off, section 3.2, hold only for tRFC1,
  tRFCsb and tRFM of 8 cycles or more, and the checkers are off outside that range. The scaled
  timing set of the formal harness is outside it, so the harness simulation does not check them
  (Formal verification, section 6).
- The per-rank ALERT check of the DRAM model takes the first refresh unit of a rank after the
  episode start as forced, because the command bus does not show whether the controller held a
  forced claim (tb_dram DDR5 subchannel model, section 4.3).
- The top-level testbench and its reference model follow the geometry of `hz_pkg`, so the small
  build runs them, but the performance tests assume the full-size bank count. The small build
  runs `small_regs`, `small_dom_alias` and `small_long_burst` in `make test`, and `single_rw` on
  its netlist in `make pnr`.
- A miss in write mode, read or write, can close another domain's read row before its column
  command, because only hits of the current direction protect a row and a released entry's
  starvation wait restarts (Scheduler, sections 3.1 and 7.2). In `mix_demand` seed 801 one read
  row was activated six times in 100 cycles, and in `prd_quota_change` seed 1 one backlog read
  took two ACTs. The victim's budget or quota and the row's PRAC count pay for each ACT.
- Writes with no reads behind them drain slowly once the write queue is below its low watermark,
  because the scheduler returns to read mode and waits the read idle time again (Scheduler, section
  5). In `maint_alert_turnaround` seed 201, 6,353 writes took about 30,000 cycles.
- No top-level test changes a domain's enable at an apply point next to an AR or AW handshake. The
  read response rule is checked by the unit test `t_enable_change` of `hz_axi_front` and by the
  assertion `a_r_resp` of the top.
- The specification does not say how the starvation wait of a held entry counts when a younger
  request of its own pair takes the pair's budget. `order_held_write` counts the wait from the
  release only in intervals where an older request of the pair used the budget.
- `a_request_pair` and the top-level `limits_stop_bound` cover stop bounds of 38 and 63, above
  the 34 at which the 63 cycles of the requirements hold. At those stop bounds the port monitor of
  the testbench checks the first RFM on the subchannel and `hz_refresh_alert_check` the first RFM
  of each rank, against the bound of Refresh, RFM and ALERT Back-Off, section 3.2. The end check
  of an episode while a rank holds a forced claim (Refresh, RFM and ALERT Back-Off, section 3.3)
  has no test.
- The RTL is not formatted with one Verible option set. Most files match the defaults of
  `verible-verilog-format`, the `hz_sched` files match indented port and parameter lists, and
  `hz_ddr5_mc`, `hz_pkg`, `hz_axi_front_wr`, `hz_req_queue_entry`, `hz_ram_1r1w`, `hz_fifo` and a
  few others match neither. The repository has no formatter configuration.
