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

By default three read entries (indices 0, 1 and 63) and two write entries (0 and 31) are live. Every
other entry stays empty, so the full-size ``hz_sched`` is proved for every traffic that uses at most
five entries. A live entry is enqueued by a free input into a free slot with a free bank (one of
four: rank 0 BG 0 BA 0, rank 0 BG 0 BA 1, rank 0 BG 1 BA 0 and rank 1 BG 0 BA 0), row (one of two)
and domain (0 or 1), and its age matrix row is set at enqueue. A free input
says whether the new entry shares its block with older pending entries of the same bank and row,
and then the entry links to each of them (reads never link to reads) until that entry's column
command is on the bus, which gives ``order_ok``. ``pending`` is cleared in the cycle after the
column command is on the bus, as the queue does, and ``row_hit`` and ``row_miss`` follow the
harness issue stage. ``throttle`` and ``urgent`` are free in every cycle. An entry becomes
``starving`` 4 cycles (domain 0) or 7 cycles (domain 1) after enqueue and stays so while it is not
throttled, as the queue guarantees. An entry is freed by a free input once its column command is
done. ``hz_sched`` runs with a direction hold time (``MODE_HOLD``) of 4 cycles in place of 16, so
that the traces of S4 stay short. ``i_act_lag`` is tied low, because inside ``hz_sched`` it only
masks ``i_bank_ready.act`` and ``.pre``, which are free inputs of the harness already.

The harness parameters below set its size. The starvation tasks of section 4.2 use the values of
the last two columns, ``sched:wait3_cover`` sets ``WAIT_REACH``, and ``sched:head`` and
``sched:head_charge`` set ``HEAD_CHECK`` and ``HEAD_CHARGE`` on the default harness.

===============  ========================================  =======  ==============  ===============
Parameter        Meaning                                   Default  ``sched:wait``  ``sched:wait3``
===============  ========================================  =======  ==============  ===============
``RQ_SLOTS``     live read entries (1 to 3)                3        1               2
``WQ_SLOTS``     live write entries (1 or 2)               2        1               1
``BANKS_FV``     banks in use, first ones of the list      4        2               2
``STARVE_0``     threshold of domain 0, cycles             4        4               4
``STARVE_1``     threshold of domain 1, cycles             7        7               7
``MODE_HOLD``    direction hold time, cycles               4        4               4
``WAIT_BOUND``   S4 bound, cooperative cycles (section     92       38              56
                 4.2)
``WAIT_REACH``   the only check is that no wait is one     0        0               0
                 cycle short of the bound, which the task
                 expects to fail
``HEAD_CHECK``   check S5                                  0        0               0
``HEAD_CHARGE``  check S6                                  0        0               0
``ENV_RULES``    urgent writes and interval starts as      0        0               1
                 the queue and the refresh unit give them
===============  ========================================  =======  ==============  ===============

With fewer slots the first slots of a queue take indices 0, 1 and so on, and the last slot still
takes the last index of its queue (15 and 7 at the small build). A single slot takes index 0.

Bank readiness is free in every cycle but agrees with the open state (ACT only to a closed bank,
PRE and columns only to an open bank), as ``hz_bank_timing`` guarantees. Blocks, the maintenance
reserve, the interval start and the write cap flags are free. S4 counts the wait of an entry only
in cooperative cycles, in which every bank is ready for every command that its state allows and
no entry is throttled, no rank or bank is blocked, activations are not stopped and no maintenance
reserve is set. The wait restarts in any other cycle.

With ``ENV_RULES`` set, two of the free inputs follow the units that drive them in the controller.
A write entry may be urgent only while a pending read entry of the same bank and row is valid,
because the queue marks a write urgent only when a read of its block waits for it.
``i_interval_start`` is high at most once in 64 cycles, because interval starts are tREFI apart
(1365 cycles at the reset value). Both rules still allow more than the real units do, so a result
with them holds for the controller.

2 Properties
============

The following table gives each property with the names of its immediate assertion (for Yosys) and
its concurrent assertion (for Verilator). F1 to F3 are carried by ``hz_fv_alert_rfm`` and S1 to S6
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
S4    An entry that is pending, starving and allowed by its   ``a_wait_bound_imm``          ``a_wait_bound``
      links is granted its column command within
      ``WAIT_BOUND`` cooperative cycles in a row. The
      older starving entries of both queues are served
      first, so S4 covers oldest-first service across
      directions and banks.
S5    The head of ``hz_sched`` is granted its column command  ``a_head_bound_imm``          none
      within ENTRY cooperative cycles in a row, counted
      from its first cycle up to and including the grant,
      which is the term of the S4 bound for one entry.
S6    As S5, with 4 more cycles allowed for each column       ``a_head_charged_imm``        none
      grant to another starving entry while the head is
      held, which the S4 bound charges to that entry.
====  ======================================================  ============================  ==========================

The concurrent assertions of F1 to F3 sit in ``g_sva[b]``, one copy per stop bound, and those of S4
in ``g_sva[s]``, one copy per live entry. S5 and S6 read the head register of ``hz_sched_head`` by
its hierarchical name and are checked only by SymbiYosys, with ``HEAD_CHECK`` and ``HEAD_CHARGE``
set.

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
seconds (3600 by default) and then counts as failed. ``sched:wait3_cover`` took 1,289 to 1,875 s
beside the other CI stages and ran past 2,400 s in a run of ``.ci/run`` with a simulation build
beside it, which is why the default is above that. The FAIL line of a task gives the return
code and status of SymbiYosys and the failed assertions by name. A failure whose task and message
match an entry of ``dv/known_issues.txt`` is printed as KNOWN and does not fail the run, and any
other failure of that task does. The script asks ``scripts/summary.py``, which applies that list
for ``make test``, whether a failure matches. The script runs each task on a copy of its
``.sby`` file with the small build define. For the cover tasks the copy also turns off the VCD
traces, which take minutes per cover point for the whole harness. The witness files remain.

CI runs ``sched:head_charge``, ``sched:wait3``, ``alert_rfm:cover``, ``sched:wait3_cover``,
``alert_rfm:bmc_free``, ``sched:wait``, ``sched:prove``, ``sched:head`` and ``sched:wait_reach``
with the harness simulations, longest first. The fixed stop bound tasks ``bmc_b0``, ``bmc_b3`` and
``bmc_b7`` are not run by default, because ``bmc_free`` checks every bound from 0 to 7, and
``sched:bmc`` is not, because ``sched:prove`` proves the same properties without a bound.
``sched:wait_pdr`` is left out because it is not decided (section 4.2), ``sched:wait3_pdr`` because
it was not decided on the scheduler revision before this one and was not run on this one, and
``sched:cover`` because it runs past the task limit. The tasks that measure the longest waits of the
small harnesses (``sched:wait_max``, ``sched:wait_long``, ``sched:wait3_max`` and
``sched:wait3_long``, section 4.2) are left out too, because they measure the harness rather than
check the specification. All of them run when named in ``PROOFS``. ``sched:wait_reach``,
``sched:wait_long``, ``sched:wait3_long`` and ``sched:wait3_cover`` set ``expect fail``, so they
pass only when the engine returns a counterexample, and sby then returns 0, which the script reports
as a pass.

The following table gives the results and wall-clock times at the small build on this revision.
The machine was shared with other work, so the times are upper bounds. A BMC depth counts cycles
from reset.

==========================  =======================  ================  =========  ========  ========
Task                        Properties               Engine            Depth      Result    Time (s)
==========================  =======================  ================  =========  ========  ========
``sched:head_charge``       S6, default harness      abc scorr, bmc3   30         pass      719
``sched:wait3``             S4, 2 R 1 W, bound 56    abc scorr, bmc3   64         pass      1211
``alert_rfm:cover``         reachability             smtbmc yices      40         pass      188
``sched:wait3_cover``       a wait of 55 cycles      abc scorr, bmc3   64         not       1399
                                                                                  reached
``alert_rfm:bmc_free``      F1, F2, F3, B free       abc scorr, bmc3   40         pass      75
``sched:wait``              S4, 1 R 1 W, bound 38    abc scorr, pdr    unbounded  pass      260
``sched:prove``             S1, S2, S3               abc scorr, pdr    unbounded  pass      32
``sched:head``              S5, default harness      abc scorr, bmc3   step 27    fail      151
``sched:wait_reach``        S4, 1 R 1 W, bound 20    abc scorr, pdr    step 30    fail as   18
                                                                                  expected
==========================  =======================  ================  =========  ========  ========

Every row is from the run of ``.ci/run`` on a clean clone of revision 0b98989, with three jobs
beside the other CI stages on five cores of an 8-core machine that also ran three layout runs. The
harness simulations of section 5 passed in the same run (``alert_rfm`` 36 s, ``sched`` 82 s). The scheduler harness ties
the timing input of ``a_starve_bound`` to the reset timing set.

The bank list of the scheduler harness is built from the field widths of ``hz_pkg`` in this
revision. Before, the fourth bank (rank 1) was written as a 6-bit constant, which the small build
cut to 3 bits, so it named the first bank again and the small-build proofs used three banks.
``sched:bmc`` (pass at depth 40, 129 s) and ``sched:cover`` (time-out at 900 s) were run on that
earlier harness and not rerun.

``sched:cover`` had reached four of its five cover points (by step 8) when it was stopped. The
solver is the limit there: with bitwuzla it reached all five by step 14 within 1.5 minutes of
solver time, but bitwuzla then took 18 minutes to write the traces, and it took longer than 15
minutes on ``alert_rfm:cover`` for the same reason. Both cover tasks therefore stay on yices. The
earlier run at full size, with six tasks in parallel on an unloaded 8-core machine, took about 25 minutes,
and the following table gives its times.

======================  ====================  ===================  =========  =========  ==========
Task                    Properties            Engine               Depth      Result     Time (s)
======================  ====================  ===================  =========  =========  ==========
``alert_rfm:bmc_b0``    F1, F2, F3, B = 0     abc scorr, bmc3      40         pass       603
``alert_rfm:bmc_b3``    F1, F2, F3, B = 3     abc scorr, bmc3      40         pass       342
``alert_rfm:bmc_b7``    F1, F2, F3, B = 7     abc scorr, bmc3      40         pass       333
``alert_rfm:bmc_free``  F1, F2, F3, B free    abc scorr, bmc3      40         pass       716
``alert_rfm:cover``     reachability          smtbmc yices         40         pass       269
``sched:bmc``           S1, S2, S3            abc scorr, bmc3      40         error      (a)
``sched:prove``         S1, S2, S3            abc scorr, pdr       unbounded  pass       450
``sched:wait``          S4, hold 2, bound 40  abc scorr, bmc3      52         undecided  (b)
``sched:wait_pdr``      S4, hold 4, bound 60  abc scorr, pdr       unbounded  undecided  (c)
``sched:cover``         reachability          smtbmc yices         24         pass       971
======================  ====================  ===================  =========  =========  ==========

The table was taken before the opened-row and quiet-window rules and the forced-refresh claim order
were added to ``hz_refresh`` (maintenance specification, sections 2.1, 2.2 and 6.1.1). On the
revision with those changes ``alert_rfm:bmc_free`` (285 s) and ``alert_rfm:bmc_b7`` (160 s) were
rerun and passed at depth 40, and the ``alert_rfm`` harness simulation passed its 40 runs with seeds
1 to 6. The other tasks were not rerun. The harness simulation had found two faults of an earlier
state of the change, both fixed: a claim at the postponement limit that the same rank took again at
the end of each unit while the other rank was past the limit (``a_debt_range``), and a late RFM job
of the other rank winning a tie with its PREA against the first RFM of the subchannel (F2 one cycle
late).

The alert_rfm rows are from the run of the earlier scheduler revision. The sched rows were run on
an earlier scheduler revision, four tasks at a time beside the builds of other work on a shared 8-core
machine, so their times are longer than an idle run. (a) The Yosys step that writes the AIG of
``sched:bmc`` was stopped twice by the kernel for lack of memory on that machine and the task did
not run. ``sched:prove`` covers S1 to S3 without a bound.

(b) This was the earlier form of ``sched:wait``, a BMC of the default harness. It found no
counterexample up to depth 45 within 30 s, but depth 46, the first depth at which a starving entry
can have waited 40 cooperative cycles, was still open after more than 15 minutes when the task was
stopped. The same AIG with the hold time of 4 and the bound of 60, run by ``abc bmc3`` directly,
stopped the same way at depth 66. At the small build the same task returned a counterexample at
depth 50. (c) ``abc pdr`` on S4 had not converged after 60 minutes, in its second pass over 32
frames with some outputs timed out, and a second ``pdr`` on the hold-2 model had reached frame 22
after 11 minutes. Section 4.2 gives the proofs that replace these tasks.

The cover tasks show that the monitors are not vacuous. They reach an RFMab one cycle inside the
F1 bound, an RFMab after an ALERT that found maintenance under way, the last ACT that the RTL lets
through after an ALERT, the ALERT corner cases of section 4.1, and starving column, ACT and PRE
grants and a cooperative wait of 8 cycles. ``sched:wait3_cover`` is given in section 4.2.

An unbounded proof of F1 to F3 with ``abc pdr`` was tried and had not converged after 50 minutes
(frame 24) at full size, nor after 25 minutes (frame 18) at the small build, so the ALERT-to-RFM
proof is bounded at 40 cycles. This covers the first ALERT after the
post-reset sequence with banks open and writes in flight, and ALERTs around the first refreshes.

4.1 ALERT corner cases
----------------------

``alert_rfm:cover`` reaches the corner cases of the ALERT bound within the 40 cycles of
``alert_rfm:bmc_free``, so F1 to F3 are checked on traces that contain them. The harness tracks a
REFab from its command for tRFC1 (6 cycles), a REFsb for tRFCsb (3 cycles) and a write from its
column command for the drain time (4 cycles). A turnaround is a column command of the other
direction than the last one on the bus, picked or granted by the stand-in but not yet on the bus.
The following table gives the cover points and the step at which each was reached. A step counts
cycles from reset.

========================  ==================================================================  ====
Cover point               Reached when                                                        Step
========================  ==================================================================  ====
``c_alert_refab``         an ALERT_n fall that finds no episode while a REFab is in progress  18
``c_refab_rfm``           the first RFMab after that fall                                     28
``c_alert_refsb``         an ALERT_n fall that finds no episode while a REFsb is in progress  18
``c_refsb_rfm``           the first RFMab after that fall                                     29
``c_alert_second_stop``   a second ALERT_n fall in an episode before its first RFMab          9
``c_alert_second_burst``  a second ALERT_n fall after the first RFMab of the episode, while   16
                          RFMs are still owed or inside tRFM
``c_alert_turn_read``     an ALERT_n fall that finds no episode with a write draining and a   15
                          read behind it
``c_alert_turn_write``    an ALERT_n fall that finds no episode with a write draining, a      14
                          read as the last column on the bus and a write behind it
``c_turn_rfm``            the first RFMab after a fall with a write draining across a         22
                          turnaround
``c_quiet_rfm``           an RFMab one cycle inside the F1 bound                              23
``c_any_rfm``             an RFMab after an ALERT that found maintenance under way            18
``c_last_act``            the last ACT that the RTL lets through after an ALERT               14
========================  ==================================================================  ====

F1 and F2 start their wait only at a fall that finds no episode. A second fall in an episode is
therefore checked only by F3 (no ACT from the queues until the episode is over) and has no bound
of its own in these proofs.

4.2 Starvation bound
--------------------

The scheduler serves starving entries one at a time through a head that is kept until it is
served (scheduler specification, section 7.1). Its service bound (section 7.2) gives the S4 bound
of each harness size, and the harness computes it from ``RQ_SLOTS``, ``WQ_SLOTS`` and
``MODE_HOLD`` unless a task sets ``WAIT_BOUND``.

.. code-block:: text

   WAIT_BOUND = LAG + START + (RQ_SLOTS + WQ_SLOTS) * ENTRY
   ENTRY      = max(MODE_HOLD + 6, 13 + 1 + 3) + 1
   START      = 2
   LAG        = 0

LAG is 0 because the harness sets ``starving`` at the threshold itself. At the harness hold time of
4 cycles ENTRY is 18 cycles, so the bound is 38 cycles for one read and one write, 56 for two reads
and one write, and 92 for the default harness. The wait of an entry counts its cooperative cycles
from the first one in which it is starving up to and including its column grant, and S4 fails
when the count passes ``WAIT_BOUND``.

The following table gives the S4 tasks at the small build, from the run of section 4 except
``sched:wait_pdr``, which runs only when named and was last run before the pair order and the hit
cap of the scheduler.

=====================  ========  =====  ================  =========  ==================  ========
Task                   Entries   Bound  Engine            Depth      Result              Time (s)
=====================  ========  =====  ================  =========  ==================  ========
``sched:wait``         1 R, 1 W  38     abc scorr, pdr    unbounded  pass                393
``sched:wait3``        2 R, 1 W  56     abc scorr, bmc3   64         pass                554
``sched:wait3_cover``  2 R, 1 W  55     abc scorr, bmc3   64         not reached         1289
``sched:wait_pdr``     3 R, 2 W  82     abc scorr, pdr    unbounded  not decided         2430
=====================  ========  =====  ================  =========  ==================  ========

``sched:wait`` proves S4 without a depth on one read and one write in two banks.
``sched:wait3`` checks two reads and one write in two banks with ``ENV_RULES`` set, by BMC to a
depth of 64 cycles, which exceeds the longest threshold plus the bound (63). An entry enters in
step 1 at the earliest and starves 4 or 7 cycles later, so every wait that could pass the bound
from the shortest history after reset lies inside the depth. The check covers the waits that
start within the first 8 cycles after reset. A wait that starts after a longer history, for example behind entries and a direction left
from an earlier stretch, is not checked.

``sched:wait3_cover`` looks for an entry that has waited 55 cooperative cycles without its grant,
one short of the bound of 56, within the same 64 cycles (``WAIT_REACH`` set, ``WAIT_CHECK`` clear).
The harness asserts that no entry does, and the task expects the assertion to fail, so that its
counterexample is the trace of the cover. ``abc bmc3`` found none within the depth (932 s of
process time), so the bound of 56 cycles is not reached there and the task fails. The cover task stays in
``make formal`` as a failing check and is listed in ``dv/known_issues.txt``, so it is reported as
KNOWN and does not fail the run. An earlier form of the task, a cover with smtbmc and yices, was
stopped after 2380 s on step 56 without a result. The tasks at the earlier bound of 50 (depth 58)
gave the same verdicts: ``sched:wait3`` passed and ``sched:wait3_cover`` did not reach 49 cycles.

The following table gives the tasks that measure the longest wait of the two small harnesses. A
task passes when no wait is longer than its ``WAIT_BOUND``, and a task with ``expect fail`` passes
when one is. They were run by ``formal/run.sh`` before the bound was restated, and
``sched:wait3_max`` with ``LIMIT`` raised to 2400 s. They set their own ``WAIT_BOUND``, so the
restated bound does not change them, and they were not rerun.

====================  ========  ==============  ================  =========  ==================  ========
Task                  Entries   ``WAIT_BOUND``  Engine            Depth      Result              Time (s)
====================  ========  ==============  ================  =========  ==================  ========
``sched:wait_max``    1 R, 1 W  24              abc scorr, pdr    unbounded  pass                129
``sched:wait_long``   1 R, 1 W  23              abc scorr, pdr    step 54    fail as expected    59
``sched:wait3_max``   2 R, 1 W  41              abc scorr, bmc3   58         pass                748
``sched:wait3_long``  2 R, 1 W  40              abc scorr, bmc3   step 50    fail as expected    413
====================  ========  ==============  ================  =========  ==================  ========

The longest wait of one read and one write is therefore 24 cycles against the bound of 38, and the
longest wait of two reads and one write that ends within 58 cycles of reset is 41 cycles against
the bound of 56. ``sched:wait3_max`` covers the waits that start within the first 16 cycles after
reset. Each cycle that the ROW term of the bound adds to the pipeline of a head is caused by
another entry: an open row in the head's bank that no auto-precharge closes, an ACT or a column
command to that bank granted just before the head was known, and an ACT and a column command of
other entries that mask the head's own. With two or three live entries, which also include the
waiting one, a head rarely finds all of them. In the trace of ``sched:wait3_long`` the first head,
a write, is known two cycles after the wait starts and takes 13 cycles to its column grant, because
the ACT of a read that the first step also named opens its bank to another row in the cycle after
it became the head. The second head, that read, takes 11 cycles for its PRE, ACT and column
command, and the waiting read takes 12, because the ACT of a new read to the other bank of its
bank group masks its own ACT. With the grant cycle and the cycle between heads these are 41
cycles.

S5 checks the term of one entry, ENTRY (18 cycles), for every head of the default harness.
``sched:head`` fails at step 27 (316 s, ``abc bmc3``): a write head is granted its column command
in its 19th cooperative cycle. A starving write to the same bank and row, older than the head but
throttled when the head was chosen, took the column slot in the first cycle in which the head's
write could be granted, and stage 1 then held the head's write for three cycles (scheduler
specification, section 4). The bound charges these four cycles to the older write (section 7.2 of
that specification), which S5 does not do. The task stays in ``make formal`` as a failing check
and is listed in ``dv/known_issues.txt``. On the harness with ENTRY at 16, before ACT_LOSS and
COL_LOSS were counted, the same task failed at step 24 with a write head granted in its 17th
cycle, which lost three cycles to the write of a new entry to its bank group.

S6 makes the charge. It allows a head COL_LOSS + 1 = 4 cycles more than ENTRY for each column grant
of another starving entry while the head is held. ``sched:head_charge`` finds no head of the default
harness that passes this allowance within depth 30 (468 s, ``abc bmc3``). A head that is granted
after step 30 is not checked.

Before the scheduler change of this revision, S4 failed on the same harness at the earlier service
bound of 33 cycles with waits of 40 cycles. A PRE that stage 1 had picked before any entry was the
head closed the row of a read that had just become the head with a row hit, and the head was
dropped and chosen again after each service, so stage 1 picked row commands and the direction
without a head in the two cycles that followed. The first part of the change (stage 2 drops a PRE
to a bank in which the next head hits) still failed the bound of 33 at step 40. The whole change
and the restated bound pass.

``sched:wait_pdr`` runs S4 on the default harness (three reads, two writes, four banks, without
``ENV_RULES``) at the earlier bound of 82 with ``abc pdr``. It was run once, outside CI, and was not
decided, and it was not rerun at the bound of 92. It was stopped after 2430 s, in a later pass of
``pdr`` after it had reached frame 37, with some outputs timed out. No BMC of this harness to the
depth of 100 cycles (the threshold of 7 plus the bound of 92, plus one) was run, because a BMC of
the same harness with ``ENV_RULES`` set at the bound of 55, on the scheduler revision before this
change, did not finish frame 61 in 14 minutes. S4 on the default harness is checked only by the
harness simulation of section 5 and by ``a_starve_bound`` in the top-level tests.

5 Simulation of the properties
==============================

Each property is also written as a concurrent assertion in its harness, in the part compiled only
when ``YOSYS`` is not defined. ``formal/tb_fv_alert_rfm.sv`` and ``formal/tb_fv_sched.sv`` drive
the harnesses with random inputs in Verilator (40 runs of 4000 cycles each, seed 1) with the
assertions of the units enabled as well. In simulation the quiet time of 256 cycles runs in full.
Every other run of the scheduler harness spends 200 of each 250 cycles in the cooperative state of
S4, so that long cooperative waits occur, and the run prints the longest one.

6 Not proved
============

The following are outside these proofs:

* F1 to F3 beyond 40 cycles after reset and at the reset timing set. Longer histories (an ALERT
  after several episodes) are covered only by the harness simulation.
* Periodic mode, the follow-on episode, and a bound on the RFM after a second ALERT in an episode
  (section 4.1).
* The ALERT bound per rank and its exceptions. ``hz_refresh_alert_check`` asserts them
  (``a_rank_alert_bound``) in simulation only, because it is compiled out when ``SYNTHESIS`` is
  defined. The timing set of section 3 is outside the range for which Refresh, RFM and ALERT
  Back-Off, section 3.2, states them, so the harness simulation of section 5 does not check them.
* Attribution, accounting and activation budgets of ``hz_prac``.
* The starvation threshold itself and its tick lag (the queue raises ``starving``), the share
  credits, and the DRAM timing part of the service time. S4 bounds the scheduler part only, in
  cooperative cycles from the cycle an entry is starving.
* Queue traffic with more than five live entries.
* S4 on two reads and one write beyond 64 cycles after reset, S4 on the default harness (section
  4.2), S5 for a write head, which fails, S6 beyond 30 cycles after reset, and in any case S4 with
  readiness, blocks or throttles that are withheld or toggled inside the wait, and the direction
  hold time of 16 cycles.
* Per-ID order and loss or duplication in the read response path of ``hz_axi_front``.
