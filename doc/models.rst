===================================
Hazelton-DMC protocol models
===================================

1 Overview
==========

Two Murphi models check the ordering and maintenance protocols of the controller at the smallest
sizes at which requests collide. The message model (``model/messages.m``) covers per-ID read order,
same-block order with queue entry reuse, and the ALERT and RFM exchange with two ranks. The pipeline
model (``model/pipeline.m``) steps the scheduler pipeline cycle by cycle with its bank tables,
in-flight masks and maintenance sequencers. Both are checked with Rumur by ``make model``, which runs
``model/run.sh`` outside CI. Every run is capped at five minutes.

In both models a message or command that its receiver does not expect is an error, idle fields are
undefined, and the end of the run is not a deadlock because a quiet rule stays enabled once all work
is done.

2 Message model
===============

2.1 Per-ID order
----------------

Two IDs send two reads each from two domains. Each domain has one AR slot and each AR is one beat,
so the splitter, the two read entries and the ID chains all collide. The scheduler may issue queued
reads in any order, and the PHY returns data in command order. An R beat is taken from the head of an
ID chain once its data is present, and its entry is freed at once. The model checks that R beats of
one ID leave in acceptance order and that every read returns.

2.2 Same-block order with entry reuse
-------------------------------------

Every request addresses one block. Up to four writes and three reads pass through two write entries
and two read entries. One rule is one controller cycle, in which at most one column command issues, a
write and a read may enqueue (the write first), and issued entries may be freed. The enqueue compare
runs against the entries valid at the start of the cycle and against the command issuing in that
cycle. A link is satisfied when its target issues, or when the entry it names has been freed or
reallocated (the allocation generation no longer matches). Each read must return the value of the
newest write that entered before it.

2.3 ALERT and RFM
-----------------

Two ranks drive one ALERT_n. A rank may raise ALERT after it has seen an ACT since its last release,
which stands for the ABO delay. It needs one or two RFMab and releases ALERT_n at the receipt of the
last one or at the end of its tRFM. The controller samples ALERT_n through two synchronizer flops and
a detection register, starts an episode, stops ACTs after the stop bound and owes each rank the
programmed one or two RFMab. A sequencer issues PREA to an open rank, waits tRP and issues its RFMs
tRFM apart, rank 0 first when both want slot 1. When both ranks have no RFM owed and no tRFM running,
the episode settles, and a low ALERT_n at the end of the settle time starts a follow-on episode with
ACTs still stopped. Every pair of programmed and needed counts and both release points are explored.

The following table gives the timing of this part in controller cycles.

==============================  =====
Value                           Cycles
==============================  =====
tRFM                            2
tRP                             1
Stop bound                      1
Settle time                     2
Synchronizer and detection      3
Last ACT after ALERT_n falls    4
==============================  =====

3 Pipeline model
================

Bank 0 is in rank 0 and bank 1 in rank 1, each with two rows. Two queue entries take three requests
of either kind to either bank and row. Stage 1 evaluates every entry against the readiness of the
cycle (the counters of the bus up to the previous cycle, against the three-cycle lookahead) and masks
it against the bus of the cycle and the grants of the cycle. Stage 2 picks one column and one row
candidate among the stage 1 results, masked against its own previous grants (same entry, same bank,
and a column command on the other rank). The choice is free but stage 2 never idles while it has a
candidate, so every pick policy is covered. PRE is eligible only when no pending entry hits the open
row, and a column command takes auto-precharge when no other pending entry hits its row. The issue
stage registers the grants and the maintenance command onto the bus.

Each rank has a sequencer that performs one refresh. It blocks ACTs and column commands to its rank,
waits BLOCK_COVER cycles, decides on the readiness of the cycle and reserves slot 1 for the next one,
so the PREA is on the bus three cycles after the decision. It then waits three cycles, until
readiness includes its own PREA, and issues REF the same way. The block is released three cycles
after the REF reservation. Rank 1 yields slot 1 to rank 0 in a cycle in which both would reserve.

The bus is checked against the same counters at zero (legal in that cycle). The following table gives
the rules of the model in controller cycles.

==============================  =====
Rule                            Cycles
==============================  =====
ACT to column (tRCD)            2
ACT to PRE (tRAS)               3
PRE to ACT or REF (tRP)         2
RD to PRE (tRTP)                1
WR to PRE                       4
Column to column, other rank    2
REF to ACT or REF (tRFC)        3
==============================  =====

The model checks that every command on the bus is legal, that the two slots of a cycle never meet on a
bank or rank, that each entry gets exactly one column command and that every grant names a pending
entry. A liveness property checks that from every state all requests can be served and every refresh
done.

4 Results
=========

The following table gives the runs of ``model/run.sh`` (``make model``) on revision c400f88 and
their results. The models have not changed since.

=================  ==========================================  ==============  ========
Run                Configuration                               States          Result
=================  ==========================================  ==============  ========
messages_order     part 1                                      1,811           No error
messages_block     part 2                                      9,076           No error
messages_alert     part 3, eight start configurations          4,945           No error
pipeline_safety    three requests, safety properties           539,032         No error
pipeline_live      two requests, liveness included             153,479         No error
=================  ==========================================  ==============  ========

The liveness run uses two requests because Rumur's liveness check at three requests ran past the
five-minute cap.

5 Counterexamples
=================

Each counterexample below was produced by turning off one constant of a model, and each constant is
on in the shipped models. The following table gives the cases and the tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - ID
     - Case
     - Covering test
   * - M1
     - ``CMP_ISSUE_RD`` and ``USE_GEN`` off. A write to block X enqueues in the cycle in which an
       older read to X issues. It links to that read, the clear on the issued bus is missed, and
       the write never issues. Either the compare against the issuing command covers reads as well
       as writes, or links to reads carry the generation.
     - None in simulation yet
   * - M2
     - ``CMP_ISSUE_WR`` and ``USE_GEN`` off. The read linked to a write issuing in its enqueue cycle
       waits on the reused entry, which waits on the read.
     - ``r5_reuse`` in the request queue unit tests (R5)
   * - M3
     - ``SPLIT_BY_ID`` off. Two ARs of one ID from two domains are split in domain order, and R
       beats leave out of order.
     - Response prediction of the reference model in the top-level tests
   * - M4
     - Settle time 0. The follow-on decision reads the synchronized ALERT_n of a rank that has
       already released. One settle cycle is enough with the model's timing.
     - None in simulation yet (R7)
   * - P1
     - ``XR_MASK`` off. Column grants in consecutive cycles to the two ranks put column commands
       one cycle apart on the bus and break the rank switch spacing.
     - Bus check ``a_rd_legal`` of the bank timing unit in every top-level test, shown to fire by
       the unit test ``assert_rank_switch`` (R2)
   * - P2
     - ``SEQ_SEES_OWN`` off. The sequencer decides REF on readiness that does not yet include its
       own PREA and issues REF inside tRP.
     - Bus checks ``a_refab_legal`` and ``a_refsb_legal`` of the bank timing unit in every
       top-level test, shown to fire by the unit test ``assert_refsb_after_act`` (R1)

6 Decisions
===========

The writer of the models made the following choices, which the specification should keep.

* ACTs stop exactly the synchronizer depth plus the stop bound after ALERT_n falls. The model's limit
  of four cycles fails at three.
* A scheduler PRE to a rank under a maintenance block is harmless (``BLOCK_PRE`` off passes), because
  REF needs every bank closed and a PRE in flight implies an open bank at the decision.
* A sequencer treats its own commands like any other command on the bus and trusts readiness only
  three cycles after its own reservation.
* A follow-on episode starts after the settle time, not as soon as one rank's RFM ends.

7 Not modelled
==============

The models leave out bandwidth shares, priorities and the starvation bound, the write and read data
paths, same-bank refresh and PREsb, tRRD and tFAW, more than one bank per rank, periodic mode, CSR
apply, activation budgets and the refresh postponement rules. The counter arithmetic of the bank
timing unit is not modelled, because the pipeline model uses cycle counters with the same lookahead.
That arithmetic is checked by the bank timing unit tests against an nCK reference.

8 Reference model of the counters
=================================

The top-level testbench carries one transaction-level reference model (``dv/tb/tb_ref_model.sv``),
written from the specification. Besides every AXI response it predicts every per-domain and global
counter from the command bus and ALERT_n, and each test compares every counter exactly with the
prediction at its end, at the setup cycle of the low-word read. The counter check is on in every
top-level test.

8.1 Events
----------

The model counts each event in the cycle that the Hazelton-DMC interface specification, section 6.5,
gives, and takes a clear to drop the events counted up to its access cycle. Episodes follow the
timeline of Refresh, RFM and ALERT Back-Off, section 3.3, and periodic holds that of its section
6.4. An episode is a demand episode or a periodic hold according to the mode live at ``hz_prac`` in
its start cycle (section 8.3). The following table gives what the model derives for each episode.

===================  ===============================================================================
Item                 Derivation
===================  ===============================================================================
Start s              f + 3 for a first low sample f with no episode active, e + 1 for a follow-on
Window               the eight newest ACTs on slot 1 up to s - 1
Charged domain       the heavy-hitter tracker after the commands up to s - 4, kept by a follow-on
                     and by a hold that becomes a demand episode
End check e          once each rank has had its ``rfm_count`` RFMabs, the last RFMab of the episode
                     plus tRFM in cycles plus the settle time plus 1, or later when the drain
                     request or another RFMab requires it
Hold end             g + 3 + S, g being the first cycle of the last run of ALERT_n high
Stall cycles         f + 3 + B to e, a follow-on from its start, a periodic hold to g + 2 + S
Demand RFMs          every RFMab on slot 1 from s to e of a demand episode, the others in PRD_RFM
ACT stop             no ACT on slot 1 in cycle y + 3 for any stall cycle y
===================  ===============================================================================

Every ACT on slot 1 is checked against the ACT stop as it reaches the bus, because the stop acts on
stage 1 of the scheduler, three cycles ahead of the bus. The stall cycles are the cycles of the
STALL counter, so this check and the counter compare see the same episode.

8.2 Heavy-hitter tracker
------------------------

The model keeps the tables and rank maxima of Refresh, RFM and ALERT Back-Off, section 4.2, from
the ACTs and RFMabs on slot 1, in bus order, and records the domain they name at the end of
every cycle, so that an episode placed three cycles in the past still reads the tables of its own
cycle s - 4.

Two tests check the charge to an attacker at the end of the run. In ``maint_attr_warmup`` three
domains read at random over 32 rows each for 20 refresh intervals with no ALERT, and domain 0 then
hammers one row while they go on reading. In ``maint_attr_budget`` domain 0 hammers one row at a
budget of 4 activations per bank and interval against light random reads. Both expect the model to
charge every episode to domain 0, the RFM counter of domain 0 to equal the number of RFMab on the
bus, its ALERT counter to equal the number of episodes, and the RFM and STALL counters of the other
domains to be zero.

8.3 Mode changes
----------------

A mode applied at the interval boundary b is live at ``hz_prac`` from x = b + 1. The periodic tests
name x to the model before the boundary. A test that only records the new mode does so a few
cycles after the boundary, so the model then places the change at x of the nearest boundary and
rewrites what it has already decided for the cycles from x on. The following table gives the
outcome of an episode in force in cycle x, as in Refresh, RFM and ALERT Back-Off, section 6.4.

=========================  =========================================================================
Episode in force in x      Model
=========================  =========================================================================
Periodic hold, switch to   Demand episode from x + 1 with the hold's start, stop cycle and charged
demand mode                domain. It owes ``rfm_count`` RFMabs per rank, its RFMabs from x + 1 on
                           count in RFM, and it ends at its end check. No EPISODE or ALERT event is
                           added. The first RFMab of each rank must be on the bus by a + 60, with
                           a = x + 1, or by one cycle after the tRFC1 of a REFab of the rank on the
                           bus by a + 2, or after the tRFM of a scheduled RFMab of the rank on the
                           bus by x, when these end later. Stop bounds above 34 are exempt.
Demand episode, switch to  Completes under demand rules. A follow-on starts as a periodic hold with
periodic mode              no stop bound, and a scheduled RFMab before the end check counts in RFM
                           and moves the end check.
=========================  =========================================================================

A hold that ends in x or earlier is not in force in x, and an episode that starts in x or later
takes the new mode. With the mode known, the RFM and PRD_RFM counters are compared across mode
changes as well. ``prd_switch_demand``, ``prd_switch_periodic``, ``prd_mode_traffic``,
``quota_switch_p2d``, ``quota_switch_d2p`` and ``quota_mode_traffic`` compare every counter with the
model, besides their own checks of STALL, EPISODE and RFM against the specification.

The following table gives the top-level runs of the model in ``make test`` of revision 0b98989,
run by ``.ci/run``, every seed of each list.

======================  ====  ==================================================================
Test list               Runs  Result
======================  ====  ==================================================================
``tests_core.list``     40    All pass
``tests_dep.list``      4     All pass
``tests_head.list``     2     All pass
``tests_iso.list``      5     All pass
``tests_limits.list``   14    All pass
``tests_maint.list``    26    All pass
``tests_mix.list``      15    All pass
``tests_order.list``    27    ``attack_bursts`` seeds 12 and 22 and ``attack_writes_spread``
                              seeds 4 and 8 fail as listed in ``dv/known_issues.txt``, the
                              others pass
``tests_perf.list``     43    All pass
``tests_prd.list``      43    All pass
``tests_quota.list``    6     All pass
``small_build.list``    3     All pass, on the small build
======================  ====  ==================================================================

A copy of the model in which a hold is never turned into a demand episode was run on
``prd_switch_demand`` seeds 1 to 8 and ``quota_switch_p2d`` seed 1, before the mixed-feature tests
were added. Every run failed on the compare of RFM against the model (seed 1 of
``prd_switch_demand`` on STALL and PRD_RFM as well), and ``prd_switch_periodic`` seeds 1 to 6 still
passed.

8.4 Not modelled
----------------

The tests that change the mode by their own register writes while RFMs are issued
(``maint_apply_hammer``, ``maint_periodic_alert`` and ``mix_modes``) turn off the RFM and PRD_RFM
comparison, and the other counters are still compared. Their counter check says so in its log
line ("every counter compared exactly but RFM and PRD_RFM").

8.5 Mixed-feature tests
-----------------------

The tests of ``dv/tb/tests_mix.list`` combine the features that the other top-level tests take one
at a time, with every choice drawn from the seed. All 16 domains send reads and writes of every
burst type, of sizes from 1 to 64 bytes and of up to 256 beats, into four address regions that
several domains share, with IDs from one pool of 16 that the domains share. Some domains also send
bursts with decode, burst type, wrap length, size and exclusive errors, and one domain may be
disabled, so that its bursts get SLVERR. One to four hot domains keep to two rows of one or two
banks and raise ALERT through the row counters of the DRAM model. Weight (0 to 8), read cap (2 to
64), write cap (4 to 32), budget (none or 4 to 24) and starvation threshold (256 to 4096 cycles)
are drawn per domain and changed for random domains at random interval boundaries while traffic
runs.

Every read is checked against the model, every counter is compared exactly in mid-run and at the
end (RFM and PRD_RFM apart in ``mix_modes``, section 8.4), and the DRAM model checks every timing,
refresh and ALERT rule. A run that does not drain fails on the watchdog. The following table gives
the tests.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Test
     - Scenario
   * - ``mix_demand``
     - Demand mode with random refresh settings (all-bank or same-bank, postponement and pull-in
       limits 0 to 4), stop bound 2 to 34, 1, 2 or 4 RFMs per episode and settle time 2 to 16.
       Two rounds of traffic, each with five applies of shadow changes, random counter clears and
       a counter check in mid-run. Between the rounds the ports are drained, ENABLE is cleared and
       the refresh and ABO settings are drawn again, because they are CFG registers.
   * - ``mix_alert``
     - As ``mix_demand`` with two to four hot domains and one round, with ALERT raised in the DRAM
       model on a random rank at ten random times, about half of them up to 60 cycles after a
       refresh. The DRAM model needs 1 to 4 RFMs to release ALERT, at receipt or at the end of
       tRFM.
   * - ``mix_modes``
     - Eight applies at random boundaries, each switching between demand and periodic mode with a
       probability of 0.7, redrawing quotas, phases and the rotation length (2 to 4) with a
       probability of 0.4, and changing up to three domains. The period is 500 to 900 cycles, the
       cap 6 to 10 at an ALERT threshold of 128, and the quotas of each phase sum to at most the
       cap. A domain may be parked on a phase outside the rotation. ALERT is raised at random
       times and, before half of the applies, 5 to 80 cycles ahead of the boundary. Falls whose
       episode starts in periodic mode are waived in the DRAM model and the monitor. After a
       periodic hold becomes a demand episode, the first RFMab must follow the boundary within 63
       cycles unless an RFMab is inside its tRFM then. STATUS.PERIODIC_LIVE is read after every
       apply. The run ends in demand mode.
   * - ``mix_weight_zero``
     - Six domains with backlogs in one shared region. Three times, one or two of them get weight
       0 at a boundary while they hold credit and queued requests, and their weights come back at
       a later boundary.

Weights change to 0 only in ``mix_weight_zero``. The other tests draw weight 0 at setup and 1 to 8
in later changes. In ``mix_modes`` the quota model (``dv/tb/tb_ref_quota_grid.sv``) judges every ACT
in periodic mode, with phase 0 in period 0 of each rank as the Hazelton-DMC interface specification,
section 6.7, gives it. In the period that holds an apply it accepts an ACT that meets either the old
or the new quota and phase, and any ACT when the apply switches to periodic mode.

The following table gives the results in ``make test`` of revision 0b98989, run by ``.ci/run``
with coverage beside the rest of the suite. ``mix_weight_zero`` first stopped on the assertion
``a_credit_weight`` of ``hz_sched_elig`` in the cycle in which a weight of 0 went live, because the
domain kept its credit. A weight set to 0 now drops the credit (Scheduler, section 6).

===================  ======  ======  ===============================================================
Test                 Seed    Result  Run
===================  ======  ======  ===============================================================
``mix_demand``       1       pass    13 episodes, 398 error beats, 76 ACTs at budget
``mix_demand``       2       pass    5 episodes, 362 error beats, 74 ACTs at budget
``mix_demand``       3       pass    9 episodes, 573 error beats, 268 ACTs at budget
``mix_alert``        1       pass    14 episodes, 10 ALERTs raised
``mix_alert``        2       pass    13 episodes, 10 ALERTs raised
``mix_alert``        3       pass    14 episodes, 10 ALERTs raised
``mix_modes``        1       pass    5 mode switches, 3 periodic holds, 2 of them in force at a
                                     switch to demand mode, 54 ACTs judged by the quota model
``mix_modes``        2       pass    6 mode switches, 4 periodic holds, 1 demand episode in force
                                     at a switch to periodic mode, 175 ACTs judged
``mix_modes``        3       pass    4 mode switches, 5 periodic holds, 2 of them in force at a
                                     switch to demand mode, 86 ACTs judged
``mix_modes``        32      pass    8 mode switches, 2 periodic holds, 1 of them in force at a
                                     switch to demand mode, 213 ACTs judged, an ALERT that falls
                                     inside the tRFM of an RFMab of rank 0 (tb_dram DDR5
                                     subchannel model, section 4.3)
``mix_weight_zero``  1 to 3  pass    no assertion, every request completed
===================  ======  ======  ===============================================================

In each of the four holds of ``mix_modes`` seeds 1 to 3 that became demand episodes an RFMab was
inside its tRFM at the switch, so the 63-cycle check was exempt, and the first RFMab followed the
switch after 57, 18, 9 and 9 cycles. The test names the switch to the model of section 8.3 and compares STALL,
but not RFM and PRD_RFM (section 8.4).

