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
  decode, four AR slots per domain, whole-burst write reservation and domain-full status outputs.
- 64-entry read queue and 32-entry write queue with per-domain caps, same-block hazard links with
  generation tags, age matrices and per-entry row-hit state.
- 64 bank machines with every DDR5 rule of the specification as phase-aware nCK counters,
  cross-rank rules included.
- Two-stage scheduler: row-hit first, oldest first, auto-precharge, read and write drain
  watermarks, weighted per-domain shares and a starvation threshold per domain.
- ALERT back-off in demand mode with a programmable stop bound and 1, 2 or 4 RFMab per rank,
  attribution of stalls and RFMs, per-(domain, bank) activation budgets, and a periodic RFM mode.
- REFab and REFsb refresh with postponement and pull-in, post-reset quiet time and PREA.
- APB4 register file with shadow registers applied at the refresh-interval boundary, sticky
  status and 64-bit per-domain and global counters, and a C header in `sw/`.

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
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy |
| `make formal` | SymbiYosys proofs (outside CI, about 25 minutes) |
| `make model` | Murphi models (outside CI) |
| `make synth` | full-size synthesis and slow-corner timing (outside CI) |

CI runs `bash .ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants`.

## Measured results

The figures below were measured by `make test` (top-level tests named in the table) and by
`make synth`, against the targets of the requirements.

| Measure | Target | Measured | Test |
|---|---|---|---|
| Data-bus utilization, random 64-byte reads from four domains | at least 0.70 | 0.855 and 0.857 | `util_random4` seeds 1, 2 |
| Row hits across bank groups | one column command and one R beat per cycle | 1.00 and 1.00 | `throughput` |
| Other domains' bandwidth under a single-row hammer, threshold 64, 350 ns RFM, budget 16, single reads | at least 0.85 of unattacked | 0.905 | `hammer_budget` seed 1 |
| The same with a burst attacker of equal weight | at least 0.85 of unattacked | 0.822 (missed) | `hammer_budget` seed 2 |
| The same without a budget (reported only) | none | 0.868 single reads, 0.810 bursts | `hammer_nobudget` seeds 1, 2 |
| Share of two backlogged domains with weights 3:1 and a blocked write | 2.7 to 3.3 | 2.909 | `shares_3to1` |
| Worst wait of a row-miss reader with threshold 256 beside row-hit streams | within its bound | 319 to 347 cycles | `starve_rowhit` seeds 1 to 6 |
| Worst write wait of a domain streaming at its write cap beside three readers | below its threshold of 1024 | 803 and 802 cycles | `write_stream` seeds 1, 2 |
| First RFM after ALERT in demand mode, stop bound 34 | at most 63 cycles | 62 | `maint_sb_bound` |
| Periodic RFM cycles with and without an attacker | identical | identical, no ALERT | `maint_determinism` |
| Activations per (domain, bank) per interval | never above the budget | exact | `budget_word` |
| Full-size synthesis, slow corner, before placement, previous scheduler and refresh revision | 2857 ps | worst slack +281 ps, 452,816 cells | `make synth` |

The last run of `bash .ci/run` on a clean clone took 21 minutes on 8 cores. `make test` gave 371
passed, 0 failed and 7 known failures, and `make mutants` killed 29 of the 30 planted faults. The
survivor (M27) is waived as equivalent, with its reason in `dv/mutants/waivers.txt`.

## Known issues

The failing tests below stay in the suite and are listed in `dv/known_issues.txt`, so they do not
fail CI. The other items are weaknesses or features that are not built yet.

- `hammer_budget` seed 2: a throttled attacker with multi-beat bursts and the same weight as the
  others leaves them 0.82 of their bandwidth at budget 16, below the 0.85 target.
- `shared_id_throttle`: a domain with a budget of one spends each interval's ACT on a row that the
  next refresh closes before its read, so its reads, and the reads sharing its ID, never complete.
- `domain_full` seed 2: an AW of a domain whose status bit is clear waits one cycle. `random_mix`
  seed 2 shows the same symptom since the scheduler serves starving entries oldest first.
- The per-domain ALERT, STALL and RFM counters are checked only as ranges, and seven maintenance
  tests switch the counter check off because the reference model and the RTL charge different
  domains in some episodes. The cause is not found yet.
- Periodic mode shares one activation cap per bank among all domains, which leaks activations
  between domains. Fixed per-domain quotas are not built.
- The RTL monitor of the ALERT bound checks the first RFM on the subchannel. The per-rank bound is
  checked by the testbenches only.
- In same-bank refresh mode with four RFMs per episode the forced-refresh window is longer than
  tREFI, so the postponement limit then depends on the gaps between episodes.
- Two reads of one block are kept in queue order, which the specification allows but does not need.
- The DRAM model checks tRREFD between REFsb commands only. A REFsb followed by an ACT to another
  bank set is checked by the RTL's own assertions, not by the model.
- An ACT in the two cycles before an interval boundary is not counted against the budget, so a
  domain can exceed its budget by one ACT per bank in an interval.
- The formal starvation property of the scheduler (S4 in doc/formal.rst) is undecided. BMC did
  not finish the first depth at which it can fail and the unbounded run did not converge, so it is
  checked only in simulation. The BMC task of the scheduler grant rules did not run for lack of
  memory, and their unbounded proof passes.
- `make pnr`, the coverage target and the formal target in CI are not built yet. The design is far
  above the 40,000 cells that one layout run can take.
