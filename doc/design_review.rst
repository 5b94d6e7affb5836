=====================
Design review record
=====================

1 Findings
==========

The microarchitecture was reviewed before design work by working concrete cases through it. Each
finding below gives the failing case, its severity, the change made and the test or run that covers
it. Tests that fail are named with their result and are listed in dv/known_issues.txt.

.. list-table::
   :header-rows: 1
   :widths: 5 8 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - R1
     - high
     - A maintenance command trusts readiness that lags the issued bus, so a REFsb right after an ACT,
       a PREA shortly after a WR granted before the block, or a starving PRE next to a hit RD on one
       bank breaks tRAS, tWR or tRTP.
     - A sequencer blocks its banks and waits until the block covers the pipeline. Maintenance
       commands go on the issued bus. PRE is eligible only for a bank with no column candidate.
     - Top-level ``r1_maint`` (REFsb, REFab and an ABO drain one to three cycles after an ACT, WR
       and RD), unit ``hz_bank_timing`` ``r1_maint``, unit ``hz_refresh`` ``t_r1_refab``,
       ``t_r1_refsb`` and ``t_refsb_rrefd``, the pipeline Murphi model (Hazelton-DMC protocol models, section 3). The PRE
       of a bank whose row the starving head hits is covered by unit ``hz_sched``
       ``head_row_kept`` and the proof tasks ``sched:prove`` (S3) and ``sched:wait3`` (section 4).
   * - R2
     - high
     - A read run on one rank followed by a WR to the other rank in the next cycle overlaps data on
       DQ, because tRTRS alone loads as zero.
     - Every rule is a command-to-command spacing, and the four cross-rank column rules are registers
       of their own. The DRAM model checks data bus occupancy.
     - Top-level ``r2_rank_alt`` with the DRAM model's data bus check, unit ``hz_bank_timing``
       ``r2_rank_default`` and ``r2_rank_stretched``.
   * - R3
     - high
     - A domain streaming writes at its write cap below the high watermark waits for starvation while
       reads are pending, and WREADY low stops every domain.
     - Whole-burst reservation at AW. Write mode also starts when a domain at its write cap has a
       live write that hits, once the trigger gap and a debt scaled by the domains' weights allow,
       or when no read has been eligible for the read idle time. Such a turn ends by the end rule
       of Scheduler, section 5 (L17).
     - Top-level ``write_stream`` seeds 1 to 6 (the writer must be served within half its
       starvation threshold, with its write bandwidth and W stall cycles reported in the README),
       unit ``hz_sched`` direction tests, ``dir_cap_turn`` and ``dir_cap_share``. The starvation
       bound that the writer falls back on is proved by ``sched:wait`` and ``sched:wait3``
       (Formal verification, section 4.2) on harnesses with one write entry. The term of a write head
       that follows another write to its bank group, with the cycles lost to grants of other
       starving entries charged to them, is checked by ``sched:head_charge`` to depth 30 on the
       harness with two write entries.
   * - R4
     - medium
     - With weights 3 and 1 and a third domain holding one blocked write, credits never reload and
       the first two domains share 1:1.
     - Credits reload when no domain with an eligible request of the current direction has credit.
     - Top-level ``shares_3to1`` (ratio 2.911), unit ``hz_sched`` ``share_3to1`` and
       ``share_3to1_equal``.
   * - R5
     - medium
     - A read enqueued in the cycle its older write issues links to that write's entry, which is
       freed and reused by a new write that waits for the read. Both wait forever.
     - The enqueue compare also sees the issuing command. Satisfied links are cleared for good and
       carry the generation of the entry they name.
     - Top-level ``r5_reuse``, unit ``hz_req_queue`` ``r5_reuse``, the messages Murphi model
       (Hazelton-DMC protocol models, section 2.2).
   * - R6
     - high
     - A domain at its read cap or held by its budget stops the one burst splitter, and a throttled
       write burst holds W, so the AXI port is held for up to an interval.
     - AR slots per domain with a round-robin splitter over domains below their cap. AW only with
       the whole burst reserved. A long burst only with no queued writes and no pair at budget,
       exempt from the budget until its last beat. In periodic mode a long burst also needs its
       domain in phase, no pair at quota and room left in the RFM period, because the exemption
       does not cover quotas. Domain-full outputs.
     - Top-level ``hammer_budget`` seed 2 (throttled multi-beat read and write bursts at weight 1
       against 8 for each victim, result in the README), ``domain_full`` and ``domain_full_rule``,
       ``prd_long_burst`` seeds 1 to 3, unit ``hz_axi_front`` ``t_long_burst`` and
       ``t_domain_full``. A long burst that waits for its phase still holds AW for every domain
       (README known issues).
   * - R7
     - high
     - ALERT_n released at the end of tRFM still reads low through the synchronizer, so a spurious
       episode starts. An ALERT just after the last RFM waits for the whole episode. A REFab one
       cycle before detection delays its rank's RFM by tRFC1.
     - The episode ends after a settle time. A follow-on episode has no stop bound and each rank's
       next RFM follows at once. The bound is stated per rank.
     - Top-level ``maint_alert_ref`` (ALERT 1 to 103 cycles after REFab and REFsb, release at
       receipt and at tRFM end), ``maint_alert_burst`` and ``maint_hammer_release``, unit
       ``hz_refresh`` ``t_alert_after_refab``, ``t_alert_burst`` and ``t_alert_held``. The DRAM
       model checks the 63-cycle bound on every episode of every test. The proof task
       ``alert_rfm:cover`` reaches an ALERT_n fall during a REFab and during a REFsb, a second fall
       before the first RFM burst ends, and a fall with a write draining across a turnaround, all
       within the 40 cycles over which ``alert_rfm:bmc_free`` checks F1 to F3 (Formal verification,
       section 4.1).
   * - R8
     - high
     - An attacker keeps an ABO episode over every interval boundary, so a safe point that needs no
       episode never comes.
     - The safe point is the next refresh-interval boundary. Work in progress completes under its
       own rules.
     - Top-level ``maint_apply_hammer`` (budget and mode changes with episodes over the boundaries,
       apply cycle checked) and ``reg_apply``.
   * - R9
     - medium
     - Single reads to one row give one ACT per tRC, and without a budget the other domains keep
       about 80 percent.
     - The activation budget is the containment. The specification recommends a budget of 16,
       which meets 85 percent for single reads (0.896) but not for a burst attacker (0.791 to 0.856
       over eleven seeds at victim weight 8, 0.778 at equal weights).
     - Top-level ``hammer_budget`` seed 1 (single reads at equal weights, budget 16, against the
       run with the attacker idle) beside ``hammer_nobudget`` and ``hammer_spread``, figures in the
       README.
   * - R10
     - high
     - The periodic timeline started at the apply, and an ALERT stayed reachable in periodic mode,
       so either moves the RFM cycles of another run.
     - The grid is counted from enable. Periodic mode caps activations per bank between scheduled
       RFMs. An ALERT in periodic mode is served and flagged.
     - Top-level ``maint_determinism`` (identical RFM cycle lists with and without an attacker, no
       ALERT), unit ``hz_refresh`` ``t_periodic``.
   * - R11
     - medium
     - Stage 2 with in-flight masks, class select, age pick over 96 entries and the command field
       mux estimates at 3.2 ns against 2.857 ns.
     - Stage 2 registers grant indexes and the issue stage reads the fields. Masks are precomputed
       in stage 1.
     - ``make synth`` with the scheduler paths reported (Synthesis and timing, section 2). Every
       unit meets 2857 ps at the slow corner before placement, the scheduler with +641.0 ps
       (revision 89122d9). The small build of ``hz_sched`` passed its layout checks (section 4.3
       of the same document).
   * - R12
     - medium
     - With a budget RAM word indexed by bank group, two ACTs of one domain to BG0 and BG1 one cycle
       apart lose an increment.
     - A word holds one bank's counts for eight domains, so two updates of a word are at least tRC
       apart. A 1024-bit at-budget vector serves the enqueue lookup.
     - Top-level ``budget_word``, unit ``hz_prac`` ``t_budget_word``.

2 Second review
===============

A second reading of the plan against the requirements found the cases below. The table gives the
same columns as section 1.

.. list-table::
   :header-rows: 1
   :widths: 5 8 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - S1
     - high
     - One domain hammers a row at one ACT per tRC while three others read at random. The window of
       the last eight ACTs holds mostly victim ACTs, so stalls and RFMs are charged to a victim.
     - Stalls and RFMs are charged by per-(domain, bank) activation counts kept since the last RFM.
       That rule failed in its turn (R13) and was replaced by per-bank heavy-hitter tables.
     - See R13.
   * - S2
     - high
     - A throttled domain fills its write cap with writes that cannot activate. The at-cap trigger
       forces write mode, no write is eligible, and the direction flips every cycle.
     - Throttled writes that miss are stuck, so they move no write-mode trigger, and throttled
       writes are never starving.
     - Top-level ``throttled_writes`` (victims keep 0.97 of their bandwidth), unit ``hz_sched``
       ``dir_throttled``.
   * - S3
     - high
     - A throttled domain with no queued writes presents a long write burst, which holds AW for every
       domain. An AR presented in the cycle after the read-full flag changes finds no slot.
     - Write-full is also set while any pair of the domain is at budget. Four AR slots per domain
       with read-full set when two or fewer are free.
     - Top-level ``domain_full``, unit ``hz_axi_front`` ``t_domain_full``.
   * - S4
     - high
     - Rows brought just below the threshold in demand mode raise an ALERT after a switch to periodic
       mode, and serving it moves the RFM schedule.
     - In periodic mode an ALERT blocks activations until the scheduled RFMs clear it, and no RFM is
       issued off the grid.
     - Top-level ``maint_periodic_alert``, unit ``hz_refresh`` ``t_periodic_alert``.
   * - S5
     - high
     - The shared per-bank activation cap of periodic mode lets one domain see another's activations
       through its own latency and lock it out of a bank.
     - Fixed per-domain quotas of ACTs per bank and RFM period with rotation phases on the grid
       (``DOM_PRD``, ``PRD_ROT``). The total cap per bank stays as the DRAM safety bound, and a
       setting whose quotas of one phase exceed it sets ``STATUS.QUOTA_OVER``.
     - Top-level ``prd_noninterference`` (the victim activates the spy's bank zero, one, two and five
       times per period and the spy's ACT cycles do not change), ``quota_spy``, ``prd_lockout``, ``prd_determinism``, unit
       ``hz_prac`` ``t_quota``, unit ``hz_req_queue`` ``quota``.
   * - S6
     - high
     - In same-bank refresh mode a REFsb that starts inside the stop bound delays the alerting
       rank's first RFM past 63 cycles.
     - New refreshes are blocked on both ranks from the cycle in which ALERT is detected.
     - Top-level ``maint_sb_bound`` (worst first RFM 62 cycles at a stop bound of 34), unit
       ``hz_refresh`` ``t_alert_ref_due_sb``.

3 Review of the amended attribution, budgets and periodic mode
==============================================================

The attribution, budget and periodic-mode rules were amended after the cases of section 2 and
read again against the requirements. The findings and their covering tests are given below with the
same columns as section 1.

.. list-table::
   :header-rows: 1
   :widths: 5 8 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - R13
     - high
     - Victims read at random for 20 intervals with no ALERT and hold about 100 ACTs per bank each.
       An attacker then drives one row to 64 in 1,088 cycles, and counts per (domain, bank) since the
       last RFM charge the episode to a victim. A budget of 4 gives the same result every episode.
     - Stalls and RFMs go to the owner of the highest row of per-bank heavy-hitter tables (two
       entries per bank, Misra-Gries, top entry cleared by each RFM), named by a running maximum per
       rank. ALERT events still go to the domains among the last eight ACTs. The guarantee and what
       the tracker can miss are stated in Refresh, RFM and ALERT Back-Off, section 4.2.
     - Top-level ``maint_attr_warmup`` (warm-up with no ALERT, then a hammer) and
       ``maint_attr_budget`` (hammer at budget 4), both with the reference model's exact counter
       check, unit ``hz_prac`` ``t_attr_warmup`` and ``t_evt_timing``.
   * - R14
     - high
     - Domain A is at budget in a bank and writes a block, which needs an ACT and is throttled. The
       read of domain V to that block is linked behind it and waits up to an interval every interval.
     - A throttled entry with a dependant of another domain activates on the dependant's budget.
       The ACT counts against the dependant's pair and its trace field names that domain. A held
       dependant is replaced by a later request of another domain whose pair is free
       (Hazelton-DMC interface specification, section 3.5).
     - Top-level ``dep_write_read``, ``dep_read_write``, ``dep_first_held`` and
       ``dep_second_held`` (two dependants of two domains, one of them held, each served within
       its starvation bound, counters predicted by the reference model), unit ``hz_req_queue``
       ``borrow``, ``dep_first_held``, ``dep_second_held`` and ``dep_late_hold``.
   * - R15
     - medium
     - The periodic quiet window stopped columns and ACTs together, so an ACT just before the stop
       either moved the PREA and RFM by up to 7 cycles or was wasted.
     - The window stops ACTs first and columns once every opened row has had tRCD, and the PREA goes
       at a fixed point before the slot. The smallest window is restated from the ACT stop.
     - Unit ``hz_refresh`` ``t_quiet_stages`` (an ACT placed in each cycle around the stop),
       top-level ``prd_determinism`` and ``maint_determinism``.
   * - R16
     - high
     - A periodic ALERT hold waits for the next scheduled RFM, software applies demand mode first,
       and demand mode has no grid, so every row miss hangs.
     - A periodic hold in force when demand mode takes effect becomes a demand episode at once. A
       demand episode across the switch to periodic completes under demand rules, and a slot it
       delays issues late and sets ``PRD_LATE``.
     - Top-level ``prd_switch_demand`` (stop bounds 0, 16 and 34, ALERT_n falling 5 to 60 cycles
       before the boundary), ``prd_switch_periodic``, ``quota_switch_p2d`` and ``quota_switch_d2p``,
       unit ``hz_prac`` ``t_mode_demand`` and ``t_mode_periodic``, unit ``hz_refresh``
       ``t_switch_late`` and ``t_switch_demand``.
   * - R17
     - high
     - A hammer baseline with the attacker's requests spread over rows lets a run pass although the
       hammer costs the victims 20 percent against an idle attacker.
     - The baseline is the run with the attacker idle. The burst attacker runs at weight 1 against 8
       for each victim, and the equal-weight and spread runs are reported beside it.
     - Top-level ``hammer_budget`` seeds 1 to 3, ``hammer_nobudget`` and ``hammer_spread``, with the
       figures in the README.

4 Findings of later work
========================

The proofs and tests of later work found the cases below in the design as built. The table gives
the same columns as section 1.

.. list-table::
   :header-rows: 1
   :widths: 5 8 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - L1
     - high
     - Two reads and one write in one bank. A PRE that stage 1 picked while there was no head
       reaches the bus in the cycle in which a read with a row hit becomes the head, and closes
       that read's row, so the head waits for a second activation.
     - Stage 2 drops a PRE to a bank in which an entry that can be the head in the next cycle
       hits, and an ACT to a closed bank that such an entry needs (Scheduler, section 7.1).
     - Unit ``hz_sched`` ``head_row_kept`` (fails on the design before the fix), proof task
       ``sched:wait3``, top-level ``head_pre_race`` seeds 1 and 2, which take the head cycle from
       the command bus and place the PRE from two cycles before to three after it.
   * - L2
     - medium
     - A starving entry waits longer than the stated bound, because an older entry with a longer
       threshold takes the head over when it starts starving, and no entry is the head in the two
       cycles after each head is served.
     - The head is kept until its column command is granted, and the next head is found ahead, so
       it takes over in the cycle after the grant. The bound of the Scheduler specification, section 7.2, is
       restated from the remaining pipeline terms, and ``a_starve_bound`` and the harness bound
       follow the one formula.
     - ``sched:wait`` (abc pdr, one read and one write, bound 38), ``sched:wait3`` (abc bmc3,
       depth 64, two reads and one write, bound 56), ``sched:head_charge`` (abc bmc3, depth 30,
       every head of the default harness within its term with the grants of other starving
       entries charged), ``a_starve_bound`` in every top-level test. The bound contains the tick
       lag of the queue and the ACT and column losses of a head (scheduler specification, section
       7.2).
       ``sched:wait3_cover`` finds no entry that waits 55 cycles without its grant within depth
       64, and the longest wait within depth 58 is 41 cycles (``sched:wait3_max``,
       ``sched:wait3_long``), so the bound is not shown to be tight (known issue). ``sched:head``
       finds a write head of the default harness that takes 19 cycles against the term of 18,
       because an older starving write takes four of them, which the bound charges to that write
       and S5 does not (known issue).
   * - L3
     - medium
     - A throttled entry's dependant is itself throttled while a later request of a third domain
       with budget waits behind the same block.
     - A held dependant is replaced by a later candidate whose pair is free (R14).
     - See R14.
   * - L4
     - medium
     - A write-cap turn starts while the writer's rank is inside tRFC. The turn serves nothing for
       about 100 cycles but adds its weight to the debt, so the next turn comes 477 cycles later
       and a write waits 497 to 540 cycles against the 512 that ``write_stream`` allows.
     - A cycle of a turn adds no debt once the turn has served none of its writes for 32 cycles,
       and a turn that ends with a write of its set blocked starts no gap (Scheduler, section 5,
       L18).
     - Top-level ``write_stream`` seeds 1 to 6.
   * - L5
     - medium
     - A domain's enable changes at an apply point in the cycle after an AR handshake. The read
       response was formed in that later cycle, so it followed the new enable, while the
       interface specification, section 3.3, decides it at address acceptance.
     - The read splitter registers the domain enable of the AR in the handshake cycle beside the
       other AR fields and forms the response from it.
     - Unit ``hz_axi_front`` ``t_enable_change`` seeds 1 and 2 (fails on the design before the
       fix), assertions ``a_new_resp`` of ``hz_axi_front_rd_split`` and ``a_r_resp`` of
       ``hz_ddr5_mc``.
   * - L6
     - medium
     - The queue counts the starvation wait in ticks of 16 cycles, so an entry turns starving up
       to STARVE + 32 cycles after it is written, while the bound of section 7.2 of the Scheduler
       specification added STARVE alone.
     - The tick rule is stated in the Scheduler specification, section 7.1, and in the DOM_STARVE
       field, and the bound contains a LAG term of 32 cycles.
     - Unit ``hz_req_queue`` ``starve`` (window of the threshold plus 1 to 32 cycles),
       ``a_starve_bound`` in every top-level test, top-level ``head_pre_race``.
   * - L7
     - low
     - The simulation checker of the per-rank ALERT bound failed on two kinds of mode switch that
       the Refresh, RFM and ALERT Back-Off specification, section 6.4, allows: a scheduled RFMab
       still in its tRFM at the switch, and a slot RFMab on the bus just before the arm.
     - The checker gives the armed bound the end of an RFMab in its tRFM plus one cycle, and
       treats an RFMab of the first three cycles after the arm as one in progress.
     - Top-level ``mix_modes`` seeds 202 and 203 (fail with the old checker), the maintenance,
       periodic and mixed test lists, and a copy with a planted late RFM in which the checker
       fires.
   * - L8
     - high
     - A domain at its activation budget keeps single reads to many rows of one bank queued and
       then writes one beat to another row of that bank. At every boundary the read and the write
       are released together, the read queue wins the row pick, and the write is held again, so
       it is never performed although its B has returned.
     - Within a pair, a younger entry sends no ACT or PRE while an older entry of the pair in the
       other queue has its row open or needs an unthrottled ACT (Scheduler, section 3.1).
     - Top-level ``order_held_write`` seeds 1 and 2, unit ``hz_sched`` ``pair_order`` (both fail
       on the design before the fix).
   * - L9
     - high
     - A demand episode is in force when periodic mode takes effect. The grid's scheduled RFMabs
       never leave the gap that the end check needed, so the episode never ends and no ACT
       reaches the bus again.
     - Only the episode's own RFMabs move its end check (Refresh, RFM and ALERT Back-Off, section
       3.3), reported per rank by the sequencers.
     - Top-level ``limits_switch_episode`` seeds 1 to 3, unit ``hz_refresh`` ``t_switch_end``,
       ``prd_switch_periodic`` seeds 1 to 6.
   * - L10
     - high
     - A pair reaches its budget with an ACT four cycles before a boundary. The set pulse arrives
       in the boundary cycle and was taken as the new interval's, so the pair stayed throttled for
       the whole new interval and new entries of the pair disagreed with the records of
       dependants.
     - The interval clear wins over a set in the boundary cycle for an entry's own throttle, its
       record of its dependant's pair and a new entry.
     - Top-level ``budget_edge_sweep`` and ``budget_edge_random`` seeds 1 and 2, unit
       ``hz_req_queue`` ``boundary`` and ``boundary_dep``, assertions ``a_dep_pair_agrees_rd`` and
       ``a_dep_pair_agrees_wr``.
   * - L11
     - high
     - A rank was a refresh start candidate inside its own tRFC1 window while the other rank had
       to wait for it, so one rank served its debt and its pull-ins while the other passed P + 1.
       A T_RFC1 or T_RFCSB of 0 wrapped the window counter to 1023 cycles.
     - The forced, urgent and alternating order is taken before the other rank's window is
       checked, and a zero tRFC leaves no window (Refresh, RFM and ALERT Back-Off, section 2).
     - Top-level ``limits_ref_order`` seeds 1 to 6, unit ``hz_refresh`` ``t_ref_order``,
       ``t_ref_catchup``, ``t_ref_zero_rfc`` and ``t_ref_zero_rfc_sb``.
   * - L12
     - high
     - An attacker keeps many bursts to one row outstanding, so row-hit-first keeps its row open
       and the victims' reads to that bank wait until they starve. A held entry's starvation wait
       ran on while it was held, so writes released at a boundary turned starving at once.
     - An open row that has served 8 column commands while a miss of the current direction waits
       in its bank may be closed for that miss (Scheduler, section 3.1). A held entry's wait
       restarts when it is released (Scheduler, section 7.2). Write-cap turns are L17.
     - Top-level ``attack_bursts`` seeds 1 and 2, unit ``hz_req_queue`` ``starve_restart``. The
       bandwidth target is not met on every seed: seeds 12 and 22 fail at 0.806 and are listed in
       ``dv/known_issues.txt``.
   * - L13
     - medium
     - A long write burst to rank 1 was taken 21 cycles before rank 1's first period start,
       because its time left treated period 0 of rank 1 as a whole period.
     - The time left counts to the rank's next period start, with period 0 of rank 1 ending at
       floor(P / 2) (Hazelton-DMC interface specification, section 3.4).
     - Top-level ``limits_burst_rank1``, unit ``hz_axi_front`` ``t_period_room`` in both builds.
   * - L14
     - medium
     - Two simulation assertions stopped legal runs: ``a_starve_bound`` took its DRAM terms from
       the reset timing, and ``a_request_pair`` allowed a drain request at most 36 cycles after
       the arm, which stop bounds of 38 to 63 exceed.
     - ``a_starve_bound`` takes the bound of the live timing registers, and ``a_request_pair``
       expects the drain request exactly max(B, 2) - 1 cycles after the arm.
     - Top-level ``limits_timing_max`` seeds 1 and 2 and ``limits_stop_bound`` seeds 1 and 2, unit
       ``hz_sched`` ``starve_bound_live``, unit ``hz_prac`` ``t_evt_long_stop``.
   * - L15
     - medium
     - In the small build SCHED and DOM_CAPS read back with their fields moved, the top's
       ``a_apb_error`` expected PSLVERR for domains 8 to 15, and long write bursts took the full
       build's rank bit.
     - Register words are packed field by field at their map positions in both builds, the
       assertion follows the alias rule of Synthesis and timing, section 3, and the rank bit is
       the build's own.
     - Small-build top-level ``small_regs``, ``small_dom_alias`` and ``small_long_burst``, unit
       runs ``hz_csr_small`` (``field_places``) and ``hz_axi_front_small`` (``t_rank_bit``), and
       ``make lint`` of the small build.
   * - L16
     - medium
     - The unit layouts give every port 600 ps of input and output delay, which does not add up
       on the read allocation path, combinational from ``hz_req_queue`` through ``hz_axi_front``
       back into ``hz_req_queue``, and hold between units was checked by no run.
     - ``make pnr`` places the whole small build, builds its clock tree and times it at both
       corners with placement parasitics, so paths through several units and hold between units
       are checked on one clock tree.
     - Placement step of ``make pnr`` (``syn/place_timing.tcl``, Synthesis and timing, section 4).
   * - L17
     - high
     - A domain hammers one row with single reads and keeps eight writes to other rows of its bank
       queued, so it stays at its write cap. Each cap turn served its writes one per PRE, ACT and
       write recovery, about 29 cycles each, and held write mode until none was live, so the
       other three domains kept 0.79 to 0.83 of their unattacked bandwidth, with the attacker's
       writes taking 0.5 percent of the bus.
     - The cap and urgent triggers need a write of their kind that hits, and write prep lets the
       write queue win row-pick ties in read mode. A solo turn ends by its end rule, also inside
       its hold time (Scheduler, section 5).
     - Top-level ``attack_writes`` seeds 1 to 6 and, with every domain at budget 16 and T_RFM
       980, seeds 11 to 16, ``write_stream`` seeds 1 to 6, unit ``hz_sched`` ``dir_cap_ready``,
       ``dir_turn_bank`` and ``dir_turn_stall``.
   * - L18
     - high
     - The same attacker spreads its writes to new rows of two to eight banks of the other rank.
       With the fix of L17 each write-cap turn left writes of its set missing behind its own, so
       it started no trigger gap and the next turn came as soon as the debt was paid: the other
       domains kept 0.74 to 0.83, and 0.82 before L17 at eight banks.
     - A solo turn starts the gap unless a write of its set is still pending and the turn served
       none of its set, a read is the head, or a write of its set is held other than by its
       throttle (Scheduler, section 5).
     - Top-level ``attack_writes_spread`` seeds 1 and 2 (one and two banks, pass), seeds 4 and 8
       (four and eight banks, fail at 0.845 and 0.819, listed in ``dv/known_issues.txt``), seeds
       104 and 108 (four and eight banks with victims of weight 8 against 1, pass), unit
       ``hz_sched`` ``dir_turn_bank``.
   * - L19
     - medium
     - A domain at its write cap writes new rows of banks in which other domains keep read hits.
       In read mode its PRE waits for the hits, because only misses of the current direction
       count for the hit cap, so with the fix of L17 no write became a hit and the writes waited
       for their starvation threshold, 1077 cycles against the 512 of the test.
     - During write prep, write misses count for the hit cap in read mode (Scheduler, sections
       3.1 and 5).
     - Top-level ``write_cap_rowhit`` seeds 1 and 2.
   * - L20
     - low
     - ``attack_writes`` has no ALERT episode in its window, because the attacker's writes use up
       the hammered bank's budget and the pair order holds its reads behind its older writes, so
       it shows the direction rules against that attacker but not the target under ALERT.
     - None in the design. ``attack_writes_spread`` writes to other banks and has three or four
       episodes in each window, and ``hammer_budget`` covers the hammer alone.
     - Top-level ``attack_writes_spread``, ``hammer_budget``.
   * - L21
     - high
     - A pair at its periodic quota of 1 is released at a period start, and its write to row R
       takes the pair's ACT. With a T_RAS of 24 to 55 nCK the PRE of the pair's own write to row
       R + 1 was granted before the at-quota flag reached the queue and closed row R unused, so
       the pair was at its quota again and none of its requests was served in any period. A
       budget of 1 in demand mode lost the pair's ACT the same way.
     - A bank takes no row command from the cycle after an ACT to it until the throttles show
       that ACT (the activation lag, Scheduler, section 3.1, and Refresh, RFM and ALERT Back-Off,
       section 4.3).
     - Top-level ``own_pre_quota`` at T_RAS 0, 1, 8, 24, 34, 53, 54, 55 and 90 nCK,
       ``own_pre_budget`` at 1, 24, 40, 55 and 90 nCK, ``prd_determinism`` seeds 11, 2425 and 5515
       at quota 1, ROT_LEN 1, PRD_PERIOD 896 and T_RAS 47, 24 and 55 with a per-pair service
       watchdog, unit ``hz_prac`` ``act_lag``, unit ``hz_sched`` ``act_lag_hold`` and
       ``random_mix``, assertions ``a_lag_no_row``, ``a_set_in_lag`` and ``a_act_after_lag``.
