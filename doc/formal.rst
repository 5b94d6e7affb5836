=====================
Formal verification
=====================

1 Harnesses
===========

Two properties of the controller are checked with SymbiYosys on the RTL as written: the ALERT-to-RFM
bound of demand mode and the grant rules and starvation bound of the scheduler. Each proof runs on
a harness in ``formal/`` that instantiates the real units and replaces their neighbours by free
inputs, restricted only by the rules that the neighbours guarantee in the unit contract. The RTL is
read by Yosys through ``read_slang`` with ``SYNTHESIS`` and ``YOSYS`` defined.

The following table lists the harnesses.

======================  =================================  ======================================
Harness                 Units under proof                  Environment
======================  =================================  ======================================
``hz_fv_alert_rfm``     ``hz_prac``, ``hz_refresh``,       Scheduler stand-in, issue stage,
                        ``hz_bank_timing``                 ALERT_n, configuration
``hz_fv_sched``         ``hz_sched``                       Queue model, bank readiness, blocks,
                                                           issue stage
======================  =================================  ======================================

1.1 ALERT-to-RFM harness
------------------------

The scheduler is replaced by a stand-in that may place any ACT, PRE, RD, RDA, WR or WRA that the
real stage 1 would accept. A candidate is taken in stage 1 only when the registered readiness of
``hz_bank_timing`` allows it, its rank and bank are not blocked (``o_act_stop``, ``o_act_block``,
``o_col_block``, ``o_bank_block``), and the in-flight masks of ``hz_sched_bank`` for bus cycles t
and t + 1 pass. Stage 2 drops a candidate that conflicts with the previous grant and gives no row
grant in a cycle with ``o_maint_reserve``. The issue stage is a copy of the ``hz_dfi_if`` register
stage, so ``o_maint_cmd`` is on the bus two cycles after its reserve. The stand-in uses four banks
(rank 0 BG 0 BA 0, rank 0 BG 1 BA 1, rank 1 BG 0 BA 0, rank 1 BG 1 BA 1). The other 60 banks see
only rank and set commands.

``i_alert_n`` is a free input that is stable for a whole cycle. ``i_rank_pending`` is free. The
stop bound (0 to 7), RFM count, settle time (0 to 3), REF_EN, SAME_BANK, POSTPONE and PULLIN are
free and sampled in reset. REF_EN takes effect once the post-reset PREA sequence is over, as
software would set it.

1.2 Scheduler harness
---------------------

Three read entries (indices 0, 1 and 63) and two write entries (0 and 31) are live. Every other
entry stays empty, so the full-size ``hz_sched`` is proved for every traffic that uses at most
five entries. A live entry is enqueued by a free input into a free slot with a free bank (one of
four), row (one of two) and domain (0 or 1), and its age matrix row is set at enqueue. A free input
says whether the new entry shares its block with older pending entries of the same bank and row,
and then the entry links to each of them (reads never link to reads) until that entry's column
command is on the bus, which gives ``order_ok``. ``pending`` is cleared in the cycle after the
column command is on the bus, as the queue does, and ``row_hit`` and ``row_miss`` follow the
harness issue stage. ``throttle`` and ``urgent`` are free in every cycle. An entry becomes
``starving`` 4 cycles (domain 0) or 7 cycles (domain 1) after enqueue and stays so. An entry is
freed by a free input once its column command is done.

Bank readiness is free in every cycle but agrees with the open state (ACT only to a closed bank,
PRE and columns only to an open bank), as ``hz_bank_timing`` guarantees. Blocks, the maintenance
reserve, the interval start and the write cap flags are free. For S4 an open bank counts as ready
only when PRE, RD and WR are all ready, so that the hits queued ahead of a miss can drain.

2 Properties
============

The following table gives each property with the names of its immediate assertion (for Yosys) and
its concurrent assertion (for Verilator). F1 to F3 are carried by ``hz_fv_alert_rfm`` and S1 to S4
by ``hz_fv_sched``.

====  ======================================================  ============================  ==========================
ID    Property                                                Immediate assertion           Concurrent assertion
====  ======================================================  ============================  ==========================
F1    An ALERT_n fall that finds no episode, no block, no     ``a_quiet_bound_imm``         ``a_quiet_bound``
      RFM owed and no refresh within tRFC1 is followed by
      the first RFMab on the bus within 15 + B cycles.
F2    An ALERT_n fall that finds no episode is followed by    ``a_any_bound_imm``           ``a_any_bound``
      the first RFMab on the subchannel within 15 + B
      cycles, with refresh in any state.
F3    No ACT from the queues is on the bus from 7 + B         ``a_act_stopped_imm``         ``a_act_stopped``
      cycles after an ALERT_n fall until three cycles
      after the episode has ended.
S1    A column or row grant names a live, pending entry.      ``a_col_grant_pending_imm``,  ``a_col_grant_pending``,
                                                              ``a_row_grant_pending_imm``   ``a_row_grant_pending``,
                                                                                            ``a_col_grant_live``,
                                                                                            ``a_row_grant_live``
S2    No entry is given its column command twice in one       ``a_col_grant_once_imm``      ``a_col_grant_once``
      allocation.
S3    The column and row grants of one cycle never name       ``a_slots_apart_imm``         ``a_slots_apart``
      one bank.
S4    An entry that is pending, starving, allowed by its      ``a_wait_bound_imm``          ``a_wait_bound``
      links, not throttled, in an unblocked bank that is
      ready, and with no maintenance reserve, is granted
      within 40 cycles (two direction hold times and the
      pipeline).
====  ======================================================  ============================  ==========================

The concurrent assertions of F1 to F3 sit in ``g_sva[b]``, one copy per stop bound, and those of
S4 in ``g_sva[s]``, one copy per live entry.

The bound of F1 and F2 is the budget of the specification with the scaled timing set of section 3:
3 cycles for the synchronizer and the detection register, 4 for the block to pass the grants in
flight, the stop bound B, 4 for the drain (CWL + 8 + tWR = 32 nCK), 2 for tRP (12 nCK) and a
sequencing margin of 2. F1 to F3 are measured from the cycle in which the harness sees
``i_alert_n`` low after a high cycle. F3 allows ACTs up to the stop bound of the budget. The RTL
stops them one cycle earlier (the last ACT is on the bus 5 + B cycles after the fall).

3 Sizes and timing
==================

``make formal`` runs the proofs on the small build of ``hz_pkg`` (build define ``HZ_REDUCED``: 16
read and 8 write entries, 8 domains, two ranks of two bank groups of two banks), which
``formal/run.sh`` adds to the ``read_slang`` line of each task. The scheduler harness then keeps
read entries 0, 1 and 15 and write entries 0 and 7 live, and the ALERT-to-RFM stand-in uses the
same four banks, with four other banks seeing only rank and set commands. The queue traffic is
limited as described in 1.2 at both sizes. The harness simulations of section 5 run at the full
sizes.

The ALERT-to-RFM harness programs the following timing set. Every rule is about a quarter of its
DDR5-5600 value, and the drain stays the longest rule ahead of PREA, as at the reset timing set
(WR to PRE 32 nCK against tRAS 24 nCK). The stop bound keeps its relation to the budget, because
the bound grows by one cycle per cycle of B in both sets.

==================  ========  ==================  ========
Rule                nCK       Rule                nCK
==================  ========  ==================  ========
tRCD, tRP           12        tRAS                24
tRC                 36        CL, CWL             12
tRRD_S, tRRD_L      8         tFAW                16
tCCD_S, tCCD_L      8         tCCD_L_WR           8
tWR                 12        tRTP, tRTW          8
tWTR_S, tWTR_L      4, 8      cross-rank rules    8
tRFC1               48        tRFCsb              24
tRREFD              8         tRFM                40
tREFI               96 cyc    budget at B         15 + B
==================  ========  ==================  ========

The post-reset quiet time of ``hz_refresh`` (``quiet_count_r``) is a cut point, so that traces leave
reset after any number of cycles. This adds behaviours and keeps the proof sound. Every trace starts
from the state that one reset cycle produces (``sim -w``), so that ABC can merge the state of the
banks and entries that receive identical inputs (``scorr``).

4 Results
=========

``make formal`` runs ``formal/run.sh``, which runs the tasks and the two harness simulations in
parallel (``JOBS``, every core by default), prints one PASS or FAIL line each and a closing count,
and fails on any failed, undecided, erroring or missing task. Each task is stopped after ``LIMIT``
seconds (1200 by default) and then counts as failed. The script runs each task on a copy of its
``.sby`` file with the small build define. For the cover tasks the copy also turns off the VCD
traces, which take minutes per cover point for the whole harness. The witness files remain. The fixed stop bound tasks ``bmc_b0``, ``bmc_b3`` and
``bmc_b7`` are not run by default, because ``bmc_free`` checks every bound from 0 to 7.

The following table gives the results and wall-clock times of the tasks at the small build. They
were measured one or two tasks at a time on an 8-core machine that other jobs loaded to about 20
runnable processes, so the times are upper bounds. A BMC depth counts cycles from reset.

======================  ====================  ===================  =========  ========  ==========
Task                    Properties            Engine               Depth      Result    Time (s)
======================  ====================  ===================  =========  ========  ==========
``alert_rfm:bmc_free``  F1, F2, F3, B free    abc scorr, bmc3      40         pass      81
``alert_rfm:cover``     reachability          smtbmc yices         40         pass      165
``sched:bmc``           S1, S2, S3            abc scorr, bmc3      40         pass      129
``sched:prove``         S1, S2, S3            abc scorr, pdr       unbounded  pass      682
``sched:wait``          S4                    abc scorr, bmc3      50         fail      200
``sched:cover``         reachability          smtbmc yices         24         time-out  900
======================  ====================  ===================  =========  ========  ==========

``sched:cover`` had reached four of its five cover points (by step 8) when it was stopped. The
solver is the limit there: with bitwuzla it reached all five by step 14 within 1.5 minutes of
solver time, but bitwuzla then took 18 minutes to write the traces, and it took longer than 15
minutes on ``alert_rfm:cover`` for the same reason. Both cover tasks therefore stay on yices. The
earlier
run at full size, with six tasks in parallel on an unloaded 8-core machine, took about 25 minutes,
and the following table gives its times.

======================  ====================  ===================  =========  ========  ==========
Task                    Properties            Engine               Depth      Result    Time (s)
======================  ====================  ===================  =========  ========  ==========
``alert_rfm:bmc_b0``    F1, F2, F3, B = 0     abc scorr, bmc3      40         pass      603
``alert_rfm:bmc_b3``    F1, F2, F3, B = 3     abc scorr, bmc3      40         pass      342
``alert_rfm:bmc_b7``    F1, F2, F3, B = 7     abc scorr, bmc3      40         pass      333
``alert_rfm:bmc_free``  F1, F2, F3, B free    abc scorr, bmc3      40         pass      716
``alert_rfm:cover``     reachability          smtbmc yices         40         pass      269
``sched:bmc``           S1, S2, S3            abc scorr, bmc3      40         pass      147
``sched:prove``         S1, S2, S3            abc scorr, pdr       unbounded  pass      104
``sched:wait``          S4                    abc scorr, bmc3      50         fail      166
``sched:cover``         reachability          smtbmc yices         24         pass      791
======================  ====================  ===================  =========  ========  ==========

The table was taken before the opened-row and quiet-window rules were added to ``hz_refresh``
(maintenance specification, sections 2.1 and 6.1.1). After that change ``alert_rfm:bmc_b7`` was
rerun and passed at depth 40 in 305 s, and the ``alert_rfm`` harness simulation passed its 40 runs
with seeds 1 to 4. The other tasks were not rerun.

The cover tasks show that the monitors are not vacuous. They reach an RFMab one cycle inside the
F1 bound, an RFMab after an ALERT that found maintenance under way, the last ACT that the RTL lets
through after an ALERT, and starving column, ACT and PRE grants and a wait of 8 cycles.

An unbounded proof of F1 to F3 with ``abc pdr`` was tried and had not converged after 50 minutes
(frame 24) at full size, nor after 25 minutes (frame 18) at the small build, so the ALERT-to-RFM
proof is bounded at 40 cycles. This covers the first ALERT after the
post-reset sequence with banks open and writes in flight, and ALERTs around the first refreshes.

4.1 Starvation bound failure
----------------------------

S4 fails at the first cycle it can, for every bound tried from 20 to 42, so the wait of a ready
starving entry is not bounded by the scheduler in this harness. SymbiYosys then ends the task with
an error, because ``yosys-witness`` cannot map the counterexample, and ``run.sh`` counts it as a
failure. The shortest trace found (36 cycles,
bound 30) runs as follows, with every entry in bank 4 (rank 0, BG 1, BA 0):

#. Read RQ0 (row 1) is enqueued in cycle 0 and activated in cycle 3. It is a starving hit from
   cycle 5, while the scheduler is in write mode for the hold time.
#. Write WQ31 (row 0) becomes a starving miss. In cycle 16 its PRE is granted, because the PRE
   check counts only hits of the current direction (``hit_cur`` in ``hz_sched_bank``). RQ0 loses
   its row, and WQ31 is activated in cycle 20.
#. The scheduler returns to read mode in cycle 22. RQ0 is now a starving miss. Reads RQ1 and RQ63
   hit row 0, and RQ63 is linked to WQ31 (same block), so it cannot issue. Both still count as
   hits of the bank, and WQ31 is a starving hit, so RQ0 gets neither ``starve_pre`` nor a PRE
   while write mode is away.
#. New writes to the bank repeat the pattern, and RQ0 waits past every bound.

Two RTL choices combine here. A starving miss of the current direction may close the row of an
older starving hit of the other direction, and hits with ``order_ok`` clear (which cannot issue)
still hold off the PRE of a starving miss. The thresholds of 4 and 7 cycles make new writes starve
within one hold time. At the reset threshold of 1024 cycles each repetition needs a write that has
waited that long, so the wait is bounded by the queue depth, but oldest-first service among
starving entries does not hold.

5 Simulation of the properties
==============================

Each property is also written as a concurrent assertion in its harness, in the part compiled only
when ``YOSYS`` is not defined. ``formal/tb_fv_alert_rfm.sv`` and ``formal/tb_fv_sched.sv`` drive
the harnesses with random inputs in Verilator (40 runs of 4000 cycles each, seed 1) with the
assertions of the units enabled as well. In simulation the quiet time of 256 cycles runs in full.

6 Not proved
============

The following are outside these proofs:

* F1 to F3 beyond 40 cycles after reset and at the reset timing set. Longer histories (an ALERT
  after several episodes) are covered only by the harness simulation.
* Periodic mode, the follow-on episode and ALERTs during an episode.
* The ALERT bound per rank and its exceptions. ``hz_refresh_alert_check`` asserts them
  (``a_rank_alert_bound``) in simulation only, the harness simulation of section 5 included,
  because it is compiled out when ``SYNTHESIS`` is defined.
* Attribution, accounting and activation budgets of ``hz_prac``.
* The starvation threshold itself (the queue raises ``starving``), the share credits, and the
  DRAM timing part of the service time. S4 bounds the scheduler part only, from the cycle an entry
  is starving and its next command is ready.
* Queue traffic with more than five live entries, and S4 (which fails, see 4.1).
* Per-ID order and loss or duplication in the read response path of ``hz_axi_front``.
