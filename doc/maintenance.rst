=================================
Refresh, RFM and ALERT Back-Off
=================================

1 Design
========

Maintenance is split between two units. ``hz_refresh`` owns the refresh-interval
grid, the refresh policy (``hz_refresh_policy``), the periodic activation cap,
the opened-row state of the banks, the stages of the quiet windows
(``hz_refresh_window``, one per rank and grid) and one maintenance sequencer per
rank (``hz_refresh_seq``, instantiated twice, with its command choice in
``hz_refresh_seq_cmd``). ``hz_prac`` synchronizes ALERT_n, runs the ALERT
back-off (ABO) episodes, keeps the attribution, the activation budgets and the
periodic quotas, and generates the periodic RFM grid. Every maintenance command goes through slot 1 at
ROW_PHASE.

A sequencer serves one job at a time: the post-reset precharge, a demand RFM
burst, a REFab, one REFsb, or a scheduled command of the periodic grid. For
each job it asserts its blocks (``o_act_block`` and ``o_col_block`` for the
rank, or ``o_bank_block`` for the eight banks of a REFsb set), waits
``BLOCK_COVER`` cycles so that readiness covers every scheduler command still in
flight, then precharges with PREA (PREsb for a bank set) if a bank is open, and
issues the command when readiness allows it. After each command it waits three
cycles, until readiness has seen the command on the bus, before it trusts
readiness again or releases its blocks.

Refresh jobs and scheduled windows assert ``o_act_block`` alone first, so that
a row the scheduler has just opened can still take its column command before
the rank is closed. Refresh jobs keep columns open until every such row has had
its column (section 2.1), and scheduled windows for a fixed number of cycles
(section 6.1.1). Only then are the column or bank-set blocks asserted. Demand RFM
jobs block activations and columns together.

A REFsb also gates ACTs to the other bank sets of its rank for tRREFD, which
the bank-set block does not cover. The sequencer therefore asserts
``o_act_block`` for the whole rank from the cycle in which it decides a REFsb
(two cycles before the REFsb is on the bus) until readiness includes it. The
scheduler ACTs that could reach the bus in the three cycles after the REFsb are
stopped in this way. Every other maintenance command is issued inside rank
blocks that are held from ``BLOCK_COVER`` cycles before the job's first command
until readiness includes its last one, or, for PREsb, inside the bank-set block
that is held for the whole REFsb job.

1.1 Command path
----------------

The following table gives the timing of one maintenance command decided in
cycle x.

===========  =====================================================================
Cycle        Event
===========  =====================================================================
x            Sequencer reads ``i_rank_ready`` (targets the bus of x + 3), arbiter grants
x + 1        ``o_maint_reserve`` asserted, no scheduler row grant in this cycle
x + 2        ``o_maint_cmd`` valid
x + 3        Command on the bus
x + 4        Readiness covers the command, blocks released if the job is done
===========  =====================================================================

Only one maintenance command is decided per cycle. The arbiter orders requests
by class, highest first: scheduled command of the periodic grid, demand RFM job
(including its PREA) and the PREA of a quiet window, post-reset PREA, refresh
job. Ties between two requests of scheduled jobs go to rank 0, so that the
outcome depends on the grid alone. Otherwise an RFMab wins a tie against a
PREA, and other ties alternate between the ranks. A rank whose RFM job starts
late, after the end of a forced refresh, then cannot delay the first RFM of the
other rank with its PREA.

1.2 Interval grid
-----------------

``o_interval_start`` pulses in cycle e + k x tREFI (k = 1, 2, ...), where e is
the first cycle in which ``ctrl.enable`` is 1 at the unit. The grid restarts
when ENABLE is cleared and set again. No traffic or maintenance activity can
move it. A boundary in the first cycle with ENABLE clear still counts, because
the pulse is registered, so the refresh debt of section 2 rises in that cycle
if REF_EN is still set.

2 Refresh policy
================

Each rank keeps a refresh debt, counted in refresh units (one REFab, or four
REFsb covering bank indices 0 to 3 in that order). Every interval boundary adds
one unit and every completed unit removes one. A rank starts a refresh when:

* the debt has reached the urgent level, which is the postponement limit P (or
  1 when P is 0), even with requests pending, or
* the rank has no pending request (``i_rank_pending`` low) and the debt is above
  minus the pull-in limit U.

A refresh of an urgent rank drains the rank, so the debt stays at or below
P + 1 within the conditions of section 2.2.
The limits are taken from the REF register and values above 4 are treated as
4. When refresh is enabled, each rank owes P units and is urgent until the debt
reaches zero, because refreshes postponed before a reset are unknown. The debt
is kept in periodic mode as well, where each scheduled REFab completes one unit
and no debt starts a refresh (section 6.1).

The two ranks are never inside a refresh at the same time. A rank may start a
refresh only when the other rank is in no refresh job and its tRFC1 or tRFCsb
window, counted from the other rank's REF decision, has ended. A rank may start
inside its own window, and readiness then holds its REF until the window ends.
A tRFC1 or tRFCsb of 0 leaves no window. When both ranks want to start in the
same cycle, a rank with a forced claim (section 2.2) goes first, then an urgent
rank, otherwise the ranks alternate. This order is taken before the window of
the other rank is checked, so the rank that goes first waits for that window,
and the other rank starts nothing in the meantime.

Below the postponement limit an RFM always wins over a refresh that has not
issued. A refresh job whose REF has not been decided is abandoned as soon as an
RFM request arrives (a REFab job keeps its rank blocks and turns into the RFM
job). No new refresh starts on either rank from the cycle the ALERT is detected
until every RFM of the episode has left tRFM on both ranks and a further
``abo_settle`` + 3 cycles have passed, so a follow-on RFM never waits for tRFC1.

In same-bank mode a REFsb job blocks and precharges only its bank set, so the
other 24 banks of the rank keep working. Only ACTs are stopped on the rest of
the rank, while the job waits for opened rows (section 2.1) and for three cycles
at each REFsb (section 1).

2.1 Opened rows
---------------

An ACT spent on a row must be able to serve its column before maintenance
closes the row, because a domain with a small activation budget could
otherwise spend every interval's ACT on a row that the next refresh closes. The
refresh manager therefore keeps one bit per bank, set by a scheduler ACT on the
issued bus and cleared by the next column command, PRE, PREsb or PREA to that
bank. A refresh job runs as follows:

#. ``o_act_block`` is asserted for the rank, and columns stay open.
#. After ``BLOCK_COVER`` cycles every ACT granted before the block is on the
   bus. The job then waits until no bank of the rank (REFab) or of the bank set
   (REFsb) has its bit set.
#. ``o_col_block`` is asserted (REFab), or the bank-set block replaces the rank
   ACT block (REFsb), and the job continues as in section 1.

Step 2 is skipped when the refresh is forced (section 2.2), and a job in step 2
turns into the RFM job (REFab) or is abandoned (REFsb) as soon as an RFM
request arrives, as in any other refresh job. A job in step 2 that is not forced
is also abandoned when the other rank claims a forced refresh, so the wait never
delays the other rank's obligation.

A row opened for a write while the scheduler is in read mode may wait for its
column until the scheduler turns to writes. So that the rank is not kept without
activations for that time, step 2 lasts at most ``HOLD_CYCLES`` (20) cycles from
the activation block. A job whose rows are still waiting then gives way: the
blocks are released, those banks are marked, and the rank starts no refresh
that is not forced until every marked bank has had its column or has been
closed. The row keeps its wait all the same, and it ends, at the latest, when
the refresh becomes forced (section 2.2). A refresh that is not forced starts
with a debt of at least P (or when the rank has no pending request, in which
case no opened row waits), so the wait ends within 2 x tREFI - W cycles. Row
hits on open rows continue during step 2.

2.2 Forced refresh
------------------

A rank whose debt is above P must refresh before the next interval boundary.
Such a rank claims a forced refresh when all of the following hold:

* the next boundary is less than W cycles away,
* the rank owes no RFM of a current episode,
* the other rank holds no claim and is in no refresh job or tRFC window, other
  than a refresh job that still waits for opened rows,
* the other rank is not ready to claim with a larger debt, or with an equal
  debt and the alternation turn.

The claim is held until the last REF of the unit has been decided. While it is
held, RFM requests of later episodes do not abandon the refresh and their RFMs
issue after it, and the other rank starts no refresh. The window W is given
below, with every term in cycles (nCK / 8 rounded up).

=====================  ========================================================
Refresh mode           W
=====================  ========================================================
All-bank               2 x (rfm_count x tRFM + tRFC1 + stop_bound + 64)
Same-bank              2 x (rfm_count x tRFM + 4 x tRFCsb + stop_bound + 64)
=====================  ========================================================

The window allows the second rank to wait for the first rank's unit and for
one episode of its own. The debt therefore stays at or below P + 1 when tREFI is
at least W, even with ALERT_n held low and back-to-back follow-on episodes.

When W is longer than tREFI, the obligation of a rank at P + 1 cannot be met
inside one interval in every case. A rank whose debt equals P (with P at least
1) then also claims a forced refresh, under the same conditions, once the
boundary after next is less than W cycles away, that is from cycle
2 x tREFI - W of the interval on. The debt stays at or below P + 1 whenever
W is at most 2 x tREFI and P is at least 1, whatever the gaps between episodes.
With W above 2 x tREFI, or with P = 0 and W above tREFI, the design gives no
guarantee, even with no ALERT.

On average every interval must hold one unit of each rank, because the ranks
never refresh together. A tREFI of 2 x ceil(tRFC1 / 8) cycles or less in
all-bank mode (208 at the default timing set) therefore lets the debt grow
without bound, even with no ALERT, until ``a_debt_range`` of
``hz_refresh_policy`` fails. Each change of rank adds at least 5 cycles to
that figure, and 11 when the rank that takes over has a bank open.

The following table gives W at the default timing set with a stop bound of 16.

================  ==========  ==========  =============================================
Refresh mode      RFMs        W           Guarantee (tREFI = 1365)
================  ==========  ==========  =============================================
All-bank          1           614         P + 1 for every P
All-bank          4           1352        P + 1 for every P
Same-bank         1           774         P + 1 for every P
Same-bank         4           1512        P + 1 for P from 1 to 4, forced from 1218
================  ==========  ==========  =============================================

3 ALERT back-off
================

3.1 Demand mode
---------------

ALERT_n passes through ``hz_sync`` (reset value 1). An episode starts when the
synchronized ALERT_n is low and no episode is active, and ``o_episode_active``
is asserted from the detection register on, three cycles after ALERT_n falls.
Activations continue for ``stop_bound`` cycles, then ``o_act_stop`` blocks them
on both ranks. Each rank then receives ``rfm_count`` RFMab (1, 2 or 4), tRFM
apart. The episode ends when the tRFM of its last RFMab has expired on both
ranks (``i_rfm_demand_busy`` low) and ``abo_settle`` further cycles have passed
with ALERT_n high at the end. If ALERT_n is still low then, a follow-on episode
starts at once, with no stop bound, so activations stay blocked and each rank's
next RFM issues as soon as readiness allows it.

Each episode sends two pulses on ``o_rfm_req`` to both ranks. The first, in the
detection cycle, arms the sequencer: the rank owes ``rfm_count`` RFMs and starts
no refresh. The second, one cycle before ``o_act_stop`` is asserted (or in the
cycle after the first for a stop bound below 2 and for a follow-on), starts the
drain, so the sequencer's blocks and the activation stop reach the scheduler in
the same cycle.

3.2 ALERT-to-RFM bound
----------------------

The first RFMab of each rank follows the fall of ALERT_n (cycle f) within the
steps of the following table, unless a refresh or an earlier RFMab of the rank
delays it as given below. Every step is taken at the live settings. B is
``stop_bound``, and S is max(B, 2) in all-bank mode and max(B, 4) in same-bank
mode. D is the write drain CWL + 8 + tWR and R is tRP, both in cycles (nCK / 8
rounded up). D counts at least 4 cycles, because the first command of a
sequencer job is on the bus no sooner than six cycles after its blocks reach
stage 1, and R at least 4, because each further command follows the one before
by four cycles or more (section 1). The table also gives the values at the
default timing set.

==================================================  =============  ==================
Step                                                Cycles         Default timing set
==================================================  =============  ==================
Synchronizer and detection register                 3              3
Stop bound, blocks in stage 1 (section 3.1)         S              S
Last scheduler command on the bus after the block   2              2
Drain, WR at COL_PHASE to PREA at ROW_PHASE         D              17 (136 nCK)
PREA to RFMab                                       R              6 (45 nCK)
One arbitration loss to the other rank's command    1              1
Total per rank                                      6 + S + D + R  29 + S
==================================================  =============  ==================

For a stop bound of 2 or more the blocks reach stage 1 with the activation
stop, in f + 3 + B. Below 2 the drain request comes in f + 4, the cycle after
the arm request, so the blocks reach stage 1 in f + 5, after the activation
stop, and a column granted before them can still delay the drain. In same-bank
mode a command of a REFsb job decided in f + 2, the cycle before the arm, keeps
the sequencer busy until f + 6, so the blocks of the RFM job can reach stage 1
as late as f + 7.

At the default timing set the total is 63 cycles at B = 34, the largest stop
bound that meets the 63 cycles of the requirements. A stop bound of 35 was seen
to give 64 cycles in simulation.

The bound is stated per rank and counted from the episode start that the rank's
sequencer sees, which is the first request pulse on ``o_rfm_req``, three cycles
after ALERT_n fell (cycle a). A refresh job that is still waiting for opened
rows (section 2.1) gives way to the RFM at once. The first RFMab of the rank is
on the bus no later than the following cycle, whichever applies last:

* a + 3 + S + D + R, which is the fall of ALERT_n plus the total of the table,
  in every case (a + 60 at the default timing set and B = 34),
* in all-bank mode, if a REFab of the rank was on the bus at or before a + 2
  and its tRFC1 had not ended at a: E + 1, where E is the first cycle in which
  tRFC1 allows an RFMab after that REFab (REFab cycle + ceil(tRFC1 / 8)),
* if a REFsb of the rank was on the bus at or before a + 2 and its tRFCsb had
  not ended at a: E + R + 2, where E is the REFsb cycle + ceil(tRFCsb / 8),
* if the rank held a forced-refresh claim (section 2.2) at a: E + R + 2, where
  E is taken after the last REF of the unit,
* if an RFMab of the rank was on the bus at or before a + 2 and its tRFM had
  not ended at a: E + 1, where E is the first cycle in which tRFM allows the
  next RFMab (RFMab cycle + ceil(tRFM / 8)). Such an RFMab was decided before
  the first request pulse, so it is a scheduled command (section 6.4) and does
  not count as the rank's first RFMab of the episode.

A REFsb leaves the other bank sets open, so a PREA and tRP can follow the last
REFsb before the RFMab. The forced claim and the refresh in progress are
exclusive between the ranks, so one rank always meets the first rule, or its
own last rule when that applies, and the first RFMab on the subchannel is on
the bus no later than that. When both ranks are inside tRFM at a, only the
bounds of the ranks apply.

The rules hold while tRFC1, tRFCsb and tRFM are each at least 8 cycles and tRFM
is at least R + 2 cycles. A sequencer takes 8 cycles from the last command of
one job to the first command of the next, and a second RFMab of the other rank
R + 1 cycles after its first would cost a second arbitration loss. The default
timing set is well inside this range, and the scaled timing set of the proof
harness (Formal verification, section 3) is outside it. Episodes that start
before the rank's post-reset PREA has completed are exempt. Every episode start
is checked, a follow-on included.

An ALERT that is low when reset ends starts an episode at once. Its RFMs issue
after the post-reset quiet time and the post-reset PREA, which are covered by
section 5. Demand episodes run, and meet the bound of this section, while
ENABLE is 0. No slot of the RFM grid starts while ENABLE is 0, so a periodic
hold gets no scheduled RFM then other than those still owed by a slot that
started before ENABLE was cleared (section 6.1).

``hz_refresh`` instantiates ``hz_refresh_alert_check`` once per rank. The
checker takes the live timing registers and applies the rules above. It asserts
``a_rank_alert_bound`` in the cycle in which the bound of its rank runs out, and
``a_subchannel_alert_bound`` when no RFMab of either rank has reached the bus
by the subchannel bound. The checker is compiled only for simulation. ``hz_prac``
does not see the timing registers and carries no check of this bound.

3.3 Episode timeline
--------------------

The episode state is a function of ``i_alert_n``, the RFMab commands on slot 1
and the configuration alone, so the cycles below can be predicted from the
ports, except for an end check while a rank holds a forced claim (see below).
Cycles are numbered as in section 4.1, and ``i_alert_n`` is in cycle f
when the clock edge that ends cycle f samples it. B is ``stop_bound``, S is
``abo_settle`` and N is tRFM in cycles (T_RFM / 8 rounded up, 123 at 980 nCK).
The following table gives the timeline of an episode that finds no episode
active, f being the first cycle with ``i_alert_n`` low.

=============================================  ===================================
Event                                          Cycle
=============================================  ===================================
Episode start s, ``o_episode_active`` set      f + 3
First RFM request (arm), both ranks            f + 3
Second RFM request (drain)                     f + 2 + B for B of 2 or more,
                                               f + 4 otherwise
``o_act_stop`` set                             f + 3 + B
End check e                                    See below
``o_act_stop`` and ``o_episode_active`` clear  e + 1, if ``i_alert_n`` was high
                                               in cycle e - 2
=============================================  ===================================

An episode takes ``stop_bound`` as it is in cycle s - 1, and each sequencer
takes ``rfm_count`` as it is in the cycle of the arm request.

The end check e is the first cycle after the drain request d such that every
RFMab of the episode is on slot 1 by cycle e - S - N - 1, which makes e the
episode's last RFMab plus N + S + 1. The RFMabs of the episode are the
``rfm_count`` RFMabs per rank that the sequencers issue for its requests. When
no rank holds a forced claim (section 2.2) at d, they are the first
``rfm_count`` RFMabs of each rank on slot 1 from cycle d + 4 on, because a
scheduled RFMab decided before d is on the bus by d + 2 and from d on a
sequencer decides no scheduled command ahead of them (section 6.4). Other
RFMabs, those of the periodic grid included, do not move e. The grid can issue
RFMabs less than S + N + 3 cycles apart without end, and an episode that waited
for a gap between them would keep activations stopped for good.

If ``i_alert_n`` was low in cycle e - 2, a follow-on episode starts in
s = e + 1. It has no stop bound, so ``o_act_stop`` stays high, and its two RFM
requests are in e + 1 and e + 2. It then runs from its drain request as above.
A follow-on keeps the charged domain of the episode it follows, but counts as an
episode and charges ALERT events of its own.

The stall cycles of an episode are the cycles from f + 3 + B to e in which
``o_act_stop`` is high, e - f - 2 - B of them for an isolated episode, and a
chain of follow-on episodes continues the count without a gap.

4 Attribution and budgets
=========================

4.1 Accounting events
---------------------

Every event below is derived from slot 1 and from the episode timeline of
section 3.3. Cycles are numbered as on the ports: a command is in cycle t when
``o_cmd1_valid`` shows it, and s is the cycle in which an episode starts
(f + 3 for an episode that finds no episode active). The following table gives
each event, the cycle in which ``hz_prac`` asserts it and the domain it
charges.

========================  ===========================  =================================
Output                    Cycle                        Domain
========================  ===========================  =================================
``o_evt_episode``         s, for every episode start   None
                          (follow-on included)
``o_evt_alert[d]``        s + 1, for every episode     Each domain of the window
                          start
``o_evt_stall_valid``     y + 1 for each cycle y with  Charged domain of the episode
                          ``o_act_stop`` high
``o_evt_rfm_valid``       t + 1 for an RFMab in cycle  Charged domain of the episode
                          t inside a demand episode
``o_evt_prd_rfm``         t + 1 for every other RFMab  None
``o_evt_alert_periodic``  s, for a periodic hold       None
========================  ===========================  =================================

The window is the last eight ACTs on slot 1 (either rank) in cycles up to
s - 1, which is f + 2 for an episode that finds no episode active, f being the
cycle in which ALERT_n was first sampled low. The window therefore ends three
cycles later than the commands that choose the charged domain (section 4.2).
A demand episode covers the cycles from its start s to its end check e
(section 3.3). An RFMab outside every demand episode, which includes the
scheduled RFMs of periodic mode and those issued during a periodic hold, counts
as periodic. Stall cycles are charged in both modes, because a periodic hold
stops activations as a demand episode does.

4.2 Charged domain
------------------

The stall cycles and the demand RFMs of an episode are charged to one domain,
which is chosen when the episode starts from small per-bank heavy-hitter
tables. Each of the 64 banks has two entries, numbered 0 and 1, that each hold
a row and an 8-bit count. An entry whose count is zero is empty. Every ACT on
slot 1 updates the table of its bank in bus order by the first of these rules
that applies:

1. A non-empty entry holds the ACT's row. Its count is raised by one, and
   stays at 255 once there.
2. An entry is empty. The ACT's row is written into the empty entry with the
   lower number, with a count of one.
3. Both entries hold other rows. Both counts are lowered by one, and an entry
   that reaches zero is empty.

The owner of an entry is the domain of the last ACT that raised it under rule 1
or 2. Rule 3 changes no owner. An RFMab clears the top entry of each of the 32
banks of its rank, which is entry 1 when its count is greater than that of
entry 0, and entry 0 otherwise. The other entry keeps its row and count. Every
RFMab does this, periodic ones included.

Each rank keeps a running maximum, a count with a domain. A raise under rule 1
or 2 whose new count is greater than or equal to the maximum of its rank
replaces the maximum with the new count and the ACT's domain, and makes that
rank the one raised last. Rule 3 leaves the maximum alone, and an RFMab of the
rank sets it to zero. The maximum is therefore the highest count reached since
the rank's last RFMab, with the domain of the latest ACT that reached it, and no
search of the tables is ever needed.

An episode that starts in cycle s charges the domain given below, from the
tables and maxima after every ACT and RFMab on slot 1 up to cycle s - 4. For an
episode that finds no episode active this is every command before cycle f.

=====================================  =============================================
Rank maxima                            Domain charged
=====================================  =============================================
One maximum greater than the other     Domain of the greater maximum
Equal and above zero                   Domain of the maximum of the rank raised last
Both zero                              Domain of the newest ACT of the window, or
                                       domain 0 when no ACT has been seen since reset
=====================================  =============================================

A follow-on episode keeps the charged domain of the episode it follows, and so
does a periodic hold that becomes a demand episode (section 6.4).

The tables follow the Misra-Gries rule with two counters. Let n be the number
of ACTs that a bank receives after an RFMab of its rank, and c the count that
this RFMab left in the bank's other entry (zero after reset, or when that entry
was empty). While no count of the bank saturates, every row that receives more
than (n + c) / 3 of those ACTs is in the table with a count of at least its ACTs
minus (n + c) / 3. With c zero this is the third of the bank's ACTs since the
last RFMab. A row below that share can be evicted by rule 3. An attacker that
keeps each of its rows below a third of its bank's ACTs, for example by spreading
its ACTs over several rows of a bank that other domains also use, can drive a
row to the ALERT threshold without being tracked, and its episode is then
charged to the domain that holds the highest tracked count. The tables also
restart with each RFMab while the DRAM's own row counts carry over, so a row
that climbs slowly across many RFM periods may go unattributed in the same way.

The owner of an entry is needed only by the rank maximum, so it is kept there
and not in the tables. The tables hold 64 x 2 x (16 + 8) = 3,072 bits in flops.
The update is pipelined over four cycles after the ACT's bus cycle t: the bank's
entries are read and compared with the row in t + 1, the rule is applied and
written back in t + 2, and the rank maximum takes the result in t + 3, visible
from t + 4. An RFMab passes through the same stages. Two ACTs to
one bank are tRC apart and an RFMab follows the last ACT of its rank by more
than tRAS, so a read never meets a write in flight to its bank. Assertions in
``hz_prac_hh`` check both.

4.3 Activation budgets
----------------------

Counts for the 1024 (domain, bank) pairs sit in a 128 x 64 ``hz_ram_1r1w``
inside ``hz_prac_count``, which ``hz_prac_limit`` instantiates together with the
flags of the pairs at their limit and the set pulse. The per-pair valid bits and
the at-limit bits are both held by ``hz_prac_pair_flags``. ``hz_prac_quota``
uses ``hz_prac_limit`` for the periodic quotas (section 6.3). A
word holds the eight counts of one bank for the eight domains that share domain
bit 3, so word index = {domain[3], bank} and lane = domain[2:0]. Valid bits per
pair live in flops and are cleared at ``i_interval_start``. Each ACT is a
read-modify-write: the word is read in the cycle after the ACT's bus cycle and
written back in the cycle after that. Two updates of one word are to one bank,
so tRC apart, and an assertion checks that they are never in consecutive
cycles.

An ACT on the bus in cycle t counts in the interval that holds cycle t + 2, the
cycle of its write. The ACTs of the last two cycles before a boundary therefore
count in the new interval, and the count of every pair is exact in every
interval. When a pair's count reaches its domain's budget (0 means no budget),
its bit in ``o_at_budget`` is set and ``o_throttle_set_*`` names the pair for
one cycle, four cycles after the ACT was on the bus. The count is compared with
the budget in force in the cycle after the write, so an ACT that counts in a
new interval meets the budget applied at its boundary. ``o_dom_at_budget[d]``
is set in the same cycle for any pair of domain d at budget. Periodic quotas
and phases never set it (section 6.3). All are cleared at the next boundary, and a pair that
reached its budget with a write in the cycle before a boundary is not
throttled in the new interval.

Queue entries show a throttle from the cycle after its set pulse, t + 5, so a pair that has just
taken its last allowed ACT is not yet held in cycles t + 1 to t + 4. ``o_act_lag`` marks the bank
of every ACT in exactly those cycles, whether the pair reaches its limit or not, and stage 1 of the
scheduler gives the bank no row command in them (Scheduler, section 3.1).
The quotas set their pulse in the same cycle as the budgets, so the vector of the budget unit
serves both.

The recommended budget is 16 activations per bank per interval. With it, a domain that hammers one
row with single reads at threshold 64 and 350 ns RFM service leaves the other three domains 0.893
of their unattacked bandwidth (``make test``, ``hammer_budget`` seed 1, revision 0b98989). An
attacker that sends multi-beat read and write bursts leaves them 0.859 and 0.909 when each victim
has weight 8 against the attacker's 1 (seeds 2 and 302), and 0.827 at equal weights (seed 3),
which is below the 0.85 target. The weight-8 run on nine further seeds (102 to 1002 without 302),
run by hand, kept 0.859 to 0.943 on eight of them and 0.847 on seed 602, so the target against a
burst attacker of weight 1 against 8 is not met on every seed. An attacker of weight 1 against 8
that keeps many bursts to one row outstanding leaves them 0.806 to 0.927 on seeds 1 to 40
(``attack_bursts``, seeds 1, 2, 12 and 22 in ``make test`` and the others by hand), below the
target on 15 of them. The README's known issues give the cost of each part. Other budgets were
not run on this revision.

5 Reset
=======

Every control register is reset. Both sequencers hold all their blocks from
reset on and issue nothing for 256 cycles, the largest tRFC1 or tRFM that the
timing registers can hold (2047 nCK). Each sequencer then issues PREA to its
rank (rank 0 first when both are ready) and releases its blocks once readiness
shows tRP met. Refresh starts when REF_EN is set, as described in section 2.

6 Periodic mode
===============

6.1 Grid
--------

In periodic mode each maintenance command follows a fixed grid. The RFM grid
is counted by ``hz_prac`` from enable, whatever the mode, and the REF grid by
``hz_refresh`` from the interval grid. With P the RFM period and e the first
cycle with ENABLE = 1 at the units, the commands are on the bus in the cycles
given below (k = 0, 1, ...).

=========  =======  =====================================================
Command    Rank     Bus cycle
=========  =======  =====================================================
RFMab      0        e + P + 3 + k x P
RFMab      1        e + floor(P / 2) + 3 + k x P
REFab      0        e + floor(tREFI / 8) + 4 + k x tREFI
REFab      1        e + floor(tREFI / 8) + floor(tREFI / 2) + 4 + k x tREFI
=========  =======  =====================================================

Each slot carries ``rfm_count`` RFMs. The first is on the bus at the slot cycle
and each further one in the first cycle tRFM allows (123 cycles apart at 980
nCK). A scheduled command is on the bus in the first cycle, from the bus cycle
of its slot on, in which the following conditions hold:

* every earlier scheduled command of its rank is on the bus and its tRFM or
  tRFC1 has ended, where a REFab slot and an RFMab slot of one rank in the same
  cycle count the REFab as the earlier one,
* for a REFab, the other rank's last REF is on the bus at least ceil(tRFC1 / 8)
  cycles earlier, or ceil(tRFCsb / 8) if that REF was a REFsb (104 and 46 at
  the default timing set), so that its window, counted from its REF decision,
  has ended.

When both ranks have a scheduled command that can issue in the same cycle, rank
0 goes first and rank 1 follows one cycle later. The second condition keeps the
two ranks out of a refresh together (section 2), and a REFab that waits for it
is not late (section 6.1.2). In periodic mode the other rank's last REF is its
scheduled REFab, so every scheduled command issues in a cycle given by the grid
and the timing registers alone. The one exception is the first scheduled REFab
of rank 0 after a switch to periodic mode, which can wait for a demand refresh
of rank 1 decided before the switch, and so depend on traffic, when
floor(tREFI / 8) + 1 is less than the window of that refresh. Scheduled
commands still owed when ENABLE is cleared (the remaining RFMs of a slot that
has started, and a command waiting behind them) still issue by these
conditions, and a command of the restarted grid that meets them waits as in a
collision.

Postponement and pull-in are off, and catch-up refreshes are not issued in
periodic mode. A demand refresh job whose REF is not decided when periodic mode
goes live is dropped and releases its blocks. The grid issues one REFab per rank
in every interval, so at every boundary the refresh debt of section 2 is back
at the value it had when periodic mode took effect, and demand mode continues
from it. The debt is restarted at P only when REF_EN is set, because a restart
at each switch to demand mode would issue P refreshes ahead of the DRAM's
schedule every time.

The second condition adds at most one tRFC1 window of the other rank to the wait
of a REFab, and so to the wait of an RFM slot of its rank that meets that REFab.
A scheduled command then waits for at most one slot of the other kind of its
rank and one tRFC1 window of the other rank when P and tREFI are each long
enough for the RFMs of one slot, two REFabs and the quiet window, which also
covers the cycles lost to the other rank's scheduled commands in the same cycle.
P and tREFI must therefore each be at least rfm_count x ceil(tRFM / 8) + 2 x
ceil(tRFC1 / 8) + ``prd_quiet`` cycles (732 at the default timing set with four
RFMs, 486 with two and 363 with one). With a shorter period the scheduled
commands can fall later from period to period until three of them collide, and
the RFMs still owed from one slot or a REFab can then be dropped.

6.1.1 Quiet window
^^^^^^^^^^^^^^^^^^

Each slot is preceded by a quiet window of Q = ``prd_quiet`` cycles. For the
RFM grid the window is ``o_prd_quiet`` of ``hz_prac``, which is asserted for
the Q cycles that end the cycle before ``o_prd_slot``. The REF grid has a window
of the same shape inside ``hz_refresh``. The sequencer counts the window from
its first cycle, so every step below depends on the grid and the timing
registers alone, and no ACT or column placed around the steps can move a PREA
or an RFM. The following table gives the steps for a slot whose command is on
the bus in cycle S, with D = ceil((tRCD + 4) / 8) and L = ceil(tRP / 8) + 1.

=============  ==============================================================================
Cycle          Event
=============  ==============================================================================
S - 3 - Q      First window cycle, seen by the sequencer
S - 2 - Q      ``o_act_block`` asserted, last scheduler ACT of the rank on the bus at S - Q
S - 2 - Q + D  ``o_col_block`` asserted, last column of the rank on the bus at S - Q + D
S - L          PREA on the bus, if a bank of the rank is open
S              RFMab or REFab on the bus
=============  ==============================================================================

A row opened by the last ACT allowed (cycle S - Q) can take its column in cycle
S - Q + D, the first cycle tRCD allows at COL_PHASE, so no ACT before the stop is
wasted. The PREA point leaves tRP and one lost arbitration cycle before the slot.
If the rank is not ready at that point the PREA issues as soon as readiness
allows it. At the default timing set D is 7 and L is 7 cycles.

The smallest window that always lets the PREA go at its point after a WR in the
last column cycle is Q = D + L + ceil((CWL + 8 + tWR - 4) / 8), which is 31 cycles
at the default timing set. The reset value of ``prd_quiet`` is 32.

6.1.2 Late commands
^^^^^^^^^^^^^^^^^^^

A scheduled command that is not requested in its slot cycle issues as soon as it
can and pulses ``o_prd_late`` (STATUS PRD_LATE), unless an earlier scheduled
command of the rank is still owed or inside its tRFM or tRFC1, which is a
collision on the grid. An RFM of a demand episode never counts as such an
earlier command.

6.2 Activation cap
------------------

In periodic mode each bank may receive at most ``prd_act_cap`` ACTs (all
domains together) between two RFMab of its rank. A bank that reaches the cap
is blocked through ``o_bank_block`` as soon as it is closed, so its open row
keeps serving hits, until the next RFMab of its rank. The block is set two
cycles after the bank closes, which is within tRP. A cap of 0 turns the cap
off.

With the highest-count mitigation of the DRAM, a cap K keeps every row below
the ALERT threshold when K x H(N) is below the threshold, where H(N) is the
harmonic number of the number N of rows per bank. For N = 65536, H(N) = 11.67.
The settings that meet the rule are given below.

================  ================  ================================
ALERT threshold   Largest cap K     K x H(N)
================  ================  ================================
64                5 (reset value)   58.3
128               10                116.7
================  ================  ================================

6.3 Quotas and rotation
-----------------------

The cap is divided into per-domain quotas that are never lent. Each rank has
its own RFM periods on the grid. ``hz_prac_periodic`` pulses
``o_period_start[r]`` in every slot cycle of rank r, in either mode: cycle
e + k x P for rank 0 (k = 1, 2, ...) and e + floor(P / 2) + k x P for rank 1
(k = 0, 1, ...). This is the cycle in which ``o_prd_slot[r]`` pulses when the
slot is armed, three cycles before the scheduled RFMab is on the bus. While
ENABLE is 0 every cycle restarts both ranks.

``hz_prac_quota`` counts the ACTs of every (domain, bank) pair in a second
128 x 64 ``hz_ram_1r1w`` with the organisation and pipeline of the budget
counts (section 4.3). The valid bits of a rank's pairs are cleared at each
start of its period, so an ACT on the bus in cycle t counts in the period that
holds cycle t + 2. At each start the rank also takes, for the new period:

* the live QUOTA of every domain,
* the active flag, set when periodic mode is live,
* the period number, which is the number of starts since enable (the period
  that begins at enable is period 0), modulo the live ROT_LEN.

Period 0 of a rank runs from e to the rank's first start, which is in
e + P for rank 0 and in e + floor(P / 2) for rank 1, and its number is 0 for
every ROT_LEN. While ENABLE is 0 every cycle is a start, and an apply copies
the shadow registers in the next cycle, so a mode, quota, phase or rotation
length applied before ENABLE is set is in force from cycle e. With periodic
mode applied in this way, quota rules hold in period 0 of both ranks, every
count starts at zero in cycle e, and only the domains whose PHASE is 0 may
activate until the rank's first start.

A setting applied at an interval boundary b is live at the units from cycle
b + 1. A start of rank r in cycle b + 1 or later takes it, and a start in
cycle b or earlier keeps the previous setting to the end of its period. An
apply whose boundary is one cycle before a start of rank r therefore switches
quota rules on for that rank from the start, while an apply whose boundary is
the start cycle itself waits for the next start. The slot of a start takes
its mode from the first cycle of its quiet window (section 6.1.1), so after a
switch to periodic mode at such a start that slot carries no RFMab.

A domain is off phase in the rank when its PHASE differs from that number.
The unit keeps the period number modulo every length from 1 to 8, one 3-bit
counter each, so a new ROT_LEN gives the period number since enable modulo the
new length with no divider. The count of a pair is compared with the rank's
quota one cycle after its write, and a pair that reaches it is marked at quota
until the next start of its rank. The quota test and the counts run in both
modes, so the quota a domain sees depends only on its own ACTs and the grid.

The outputs to the queue are given below for a start of rank r in cycle B and an
ACT in cycle t.

=========================  ==============================================================
Output                     Behaviour
=========================  ==============================================================
``o_quota_clear[r]``       Pulses in cycle B when periodic mode is live or the ending
                           period was active, in every cycle while ENABLE is 0 in
                           periodic mode, and in the first cycle of demand mode for an
                           active rank
``o_at_quota``             Bit {domain, bank} set from cycle t + 4 for the ACT that
                           reaches the quota, straight from its flop. The bits of rank r
                           are cleared in the cycle after ``o_quota_clear[r]``, and every
                           consumer ignores them in a cycle with that clear
``o_quota_set_*``          Names the pair in cycle t + 4 for one cycle. It is suppressed
                           in a cycle with ``o_quota_clear`` of its rank, when the clear
                           wins
``o_off_phase``            Bit r x 16 + d, level, from a flop. Holds the state of the
                           period from cycle B + 1 on, and drops in the cycle after
                           the first cycle of demand mode
``o_evt_quota_over``       See below
=========================  ==============================================================

All of them are zero in demand mode, apart from the clear pulse in its first
cycle and the phase and at-quota bits of that cycle. The unit gates neither
vector with the mode or the clear, because such a gate drove several hundred
loads ahead of the queue's and the front end's logic. The queue therefore holds
an off-phase entry for one more cycle after a switch to demand mode. Quota rules start for a rank at its first start after periodic mode
takes effect, because the counts of the period already in progress were not
taken under quota rules. They end when demand mode takes effect, the phase
holds one cycle later than the quota holds. In the
periodic grid no ACT reaches a rank between its quiet window and the end of
tRFM after the slot, so the two-cycle offset of the counts never splits a
burst of ACTs between two periods.

The ACT stop of a quiet window is a block of the whole rank at a cycle fixed
by the grid, the same for every domain. ACTs of any domain reach the bus up to
cycle S - Q of the slot in cycle S, and none from S - Q + 1 to the slot. An ACT
that one domain places in cycle S - Q or next to it moves neither the stop nor
the PREA nor the slot. It can delay the ACT of another domain only through the
bank and bus timing of that cycle.

``o_dom_at_budget`` carries budget state only. At the reset quota of 1 a
domain reaches its quota in some bank with its first ACT of each period, and
with a rotation length above 1 it is off phase in one rank for most of the
time. Counting either would hold ``o_wr_domain_full`` for most of every period
and stop the domain's writes to open rows and to banks below quota. The write
status therefore ignores quota and phase.

The exemption of a long write burst covers the activation budget only, so the
entries of a stream are held by quota and phase like any other. The front end
takes ``o_off_phase``, ``o_at_quota`` and ``o_quota_clear`` for long bursts
alone. Such a burst starts only in ranks where its domain is in phase, had no
pair at quota in the previous cycle and has enough of the period left
(Hazelton-DMC interface specification, section 3.4), because a stream that stops
on held entries stops the W channel for every domain.

``hz_prac_quota_check`` sums, for each phase p below the live ROT_LEN, the live
QUOTA of the enabled domains whose PHASE is p, four domains per partial sum in
the first stage and the totals and the compare against ACT_CAP in the second.
``o_evt_quota_over`` is high in every cycle whose live setting of two cycles
before has a phase over a nonzero ACT_CAP. ``hz_csr`` registers it into STATUS
QUOTA_OVER one cycle later, and an APB read returns the register as it is in
the setup phase. The following table gives the first read that returns the
bit for each way of reaching such a setting.

=====================================================  ===========================
Setting reached by                                     First read, setup phase
=====================================================  ===========================
Apply at the interval boundary b, ENABLE set           b + 4
APPLY write in access phase w, ENABLE clear            w + 5
PRD_CFG write in access phase w                        w + 4
=====================================================  ===========================

6.4 ALERT and mode changes
--------------------------

An ALERT in periodic mode starts a periodic hold in s = f + 3, which pulses
``o_evt_alert_periodic`` and counts as an episode. Activations stop in
f + 3 + B and no RFM is requested off the grid. The scheduled RFMs clear the
ALERT, and with g the first cycle of the last run of cycles in which
``i_alert_n`` is high, the hold ends in cycle g + 3 + S, when ``o_act_stop`` and
``o_episode_active`` clear. A hold that ends before f + 3 + B stops no
activation. The determinism of the grid covers runs with such an ALERT, because
it moves no RFM.

The live mode changes only at an interval boundary. Let x be the first cycle in
which the new mode is live at ``hz_prac``. The following table gives what
happens to an episode that is in force in cycle x.

=============================  ===================================================
Episode in force in cycle x    Outcome
=============================  ===================================================
Periodic hold, switch to       The hold becomes a demand episode in x + 1, because
demand mode                    demand mode has no grid to clear it. The first RFM
                               request is in x + 1 and the second follows as in
                               section 3.3 from what is left of the stop bound (in
                               x + 2 when activations are already stopped). The
                               episode then ends as in section 3.3. It is not a
                               new episode, so no EPISODE or ALERT event is
                               counted, and it keeps its charged domain.
Demand episode, switch to      The episode completes under demand rules, and the
periodic mode                  scheduled RFMabs do not move its end check (section
                               3.3). If ``i_alert_n`` is still low at its end
                               check, the follow-on is a periodic hold with no
                               stop bound, so activations stay stopped until the
                               scheduled RFMs clear the ALERT.
=============================  ===================================================

After a switch to demand mode, the first RFM request in x + 1 is the episode
start a of section 3.2, so the first RFMab of each rank follows within the
bounds of that section (by x + 61 at the default timing set and a stop bound of
at most 34). A scheduled RFMab that is still inside its tRFM in cycle x delays
its rank's demand RFM until that tRFM ends, by the last rule of section 3.2,
which also covers the slot RFMab of a quiet window that reaches the bus in
x + 1. A quiet
window takes the mode at its first cycle and completes with its slot even if
the mode changes inside it.

A demand episode still in force when periodic mode takes effect completes under
demand rules. Its RFMs go ahead of every scheduled command of the rank once they
are released: a quiet window or a scheduled command not yet decided turns into
the RFM job, and a window that starts while they are served waits for them. A
scheduled command whose rank is then inside that episode's tRFM, or still
serving it, issues late and is flagged as in section 6.1.2. The grid itself does
not move.

An RFM request that arrives in demand mode while a quiet window of the periodic
grid still holds the rank (a periodic ALERT hold that becomes a demand episode
at the switch) is served the same way. The window turns into the RFM job at
once, so the first RFM of each rank follows the request within the bound of
section 3.2, and the scheduled command of that window issues late. The
conversion of the hold into a demand episode belongs to ``hz_prac``.

The activation cap count of a bank (section 6.2) runs in both modes and
restarts only at an RFMab of its rank, demand RFMs included, so a mode change
neither clears it nor starts it. When periodic mode is live from cycle x, a
closed bank whose count since the last RFMab of its rank has reached the cap
is blocked from x + 1, and no ACT reaches it on the bus from x + 4 until that
rank's next RFMab. Because ACTs to one bank are tRC apart, a bank can take at
most one ACT over the cap, in cycles x to x + 3. The first slot
after the switch may carry no RFMab (section 6.3), so such a bank can stay
blocked for up to two periods. When demand mode is live from cycle x the cap
no longer applies, and the blocks it set are released in x + 1.

7 Configuration
===============

The maintenance units use the following live configuration fields.

======================  ==================  ===========================================
Field                   Register            Use
======================  ==================  ===========================================
``enable``              CTRL[0]             Interval and RFM grids run while set
``ref_enable``          CTRL[1]             Refresh on, catch-up owed when set
``periodic``            MODE[0] (live)      Response mode
``stop_bound``          ABO[5:0]            Stop bound B, at most 34 for section 3.2
``rfm_count``           ABO[9:8]            RFMs per rank per episode or slot
``abo_settle``          ABO[23:16]          Settle cycles after the last tRFM
``ref_same_bank``       REF[0]              REFsb instead of REFab
``ref_postpone``        REF[6:4]            Postponement limit P
``ref_pullin``          REF[10:8]           Pull-in limit U
``prd_period``          PRD_PERIOD[15:0]    RFM period P in cycles, section 6.1
``prd_quiet``           PRD_CFG[7:0]        Quiet window, at least 31
``prd_act_cap``         PRD_CFG[15:8]       Activation cap K per bank
``prd_rot_len``         PRD_ROT[3:0]        Rotation length in periods, 1 to 8
``prd_quota``           DOM_PRD[7:0]        Quota per bank and period, at least 1
``prd_phase``           DOM_PRD[18:16]      Rotation phase of the domain
======================  ==================  ===========================================

8 Verification
==============

The unit testbenches model the bank timing at nCK precision from the issued
bus, drive random scheduler traffic that honours the blocks with the pipeline
latency of the contract, and check every bus command for tRAS, tRTP, tWR, tRP,
tRFC1, tRFCsb, tRREFD (REFsb to REFsb and to ACT) and tRFM. The traffic stub of
``tb_hz_refresh`` sees a maintenance command only through readiness, from the
fourth cycle after it is on the bus, as the scheduler does. Every run also
carries the assertions of the units, ``a_rank_alert_bound`` included. The
results below were taken with seeds 1 and 2 (``make unit-hz_refresh``, ``make
unit-hz_prac``) in ``make test`` of revision 0b98989, all passing. The testbench of
``hz_prac`` does not contain ``hz_refresh``.

=========================  ===================================================================
Test                       Checks
=========================  ===================================================================
t_reset_quiet              Quiet time, one PREA per rank, blocks held and released
t_r1_refab, t_r1_refsb     Maintenance right after ACT, WR and RD to the drained banks, ALERTs
t_refsb_rrefd              ACT-heavy traffic around every REFsb, tRREFD to the other bank sets
t_ref_cadence(_sb)         Busy rank refreshed only when urgent, idle rank pulled in to U
t_ref_idle                 Pull-in on both ranks, ranks never refreshing together
t_alert_refab(_sb)         ALERT during a REFab or REFsb
t_alert_after_refab(_sb)   ALERT one cycle after a REFab or REFsb is on the bus
t_alert_ref_due(_sb)       ALERT just before a refresh falls due, RFM before refresh
t_alert_burst(_end)        Second ALERT during an RFM burst, follow-on without stop bound
t_alert_reset              ALERT low when reset ends
t_alert_bound(_sb)         63 cycles on every episode at B = 34, WR-only traffic
t_alert_bound_timing       tRP of 92 nCK, tWR of 78 nCK and B = 31, first RFMab of rank 0 held
                           to the first rule of section 3.2 (66 cycles), rank 1's to 65
t_alert_held(_sb)          ALERT_n held low with four RFMs per episode, debt within P + 1
t_periodic(_burst)         Every scheduled command on its grid cycle, cap, no late slot
t_periodic_alert           ALERT in periodic mode, no RFM off the grid
t_periodic_quiet           Quiet window of 31 with WR-only traffic
t_periodic_switch          Demand to periodic at a boundary, grid unchanged
t_open_drain(_sb)          Stub serves opened rows first, no unforced refresh closes one unused,
                           activations never held alone for more than 21 cycles
t_open_drain_forced        One opened row never served, the refresh gives way after 20 cycles
                           and is forced later, P + 1 kept
t_open_drain_alert         The same with random ALERTs, the RFM skips the wait
t_sb_rfm4                  Same-bank, four RFMs per episode, random ALERTs, debt within P + 1
t_quiet_stages             One ACT per window from 3 cycles before to 3 after the ACT stop,
                           every ACT before the stop served, PREA at S - L, RFM on the grid
t_quiet_domains            Two ACTs of different domains one cycle apart in every window,
                           swept across the ACT stop, no rank block before S - Q + 1 and
                           no ACT after S - Q, PREA at S - L, RFM on the grid
t_cap_switch               Six mode changes at boundaries under ACT-heavy traffic, no ACT
                           over the cap from x + 4 with the counts of demand mode carried,
                           ACTs over the cap in demand mode
t_ref_switch               Six mode changes at boundaries with refresh on and rank 1 idle,
                           debt counted across them within P + 1 and the pull-in limit
t_switch_late              Demand episode in force at the switch to periodic, one late slot
t_switch_demand            RFM request injected at the switch to demand in a quiet window, bound
t_budget_word              One domain activating all 64 banks back to back, budgets exact
t_budget_short             The same with intervals of 150 cycles
t_budget_edge              ACTs of one pair from three cycles before to one after each
                           boundary, with a budget of 2, throttle cycles exact
t_attr(_periodic)          ALERT, stall and RFM attribution against a model of the tables
t_attr_warmup              30,000 cycles of victim ACTs with no ALERT, then a hammer, charged
                           to the attacker
t_evt_timing               Cycle of every event of section 4.1, ACTs at f - 1 and f for the
                           charged domain and at f + 2 and f + 3 for the window, stop bounds
                           16 and 0
t_mode_demand              Periodic hold turned into a demand episode, switch after and inside
                           the stop bound, first RFM within 63 cycles
t_mode_periodic            Demand episode across a switch to periodic mode, follow-on as a
                           periodic hold with ALERT_n held low
t_grid                     RFM grid, quiet window and mode latch across mode changes
t_quota                    Random ACTs of four domains on eight banks with quota, phase,
                           rotation length, cap and enable changes in mid-traffic, mode
                           changes and one disable; every quota output and the over flag
                           checked in every cycle against a model of section 6.3
t_quota_enable             Periodic mode live before enable, the phase of both ranks
                           checked in every cycle of periods 0 to 2, quota reached in
                           period 0, then disable and enable again
t_quota_edge               Periodic mode live in a start cycle of rank 0 and one cycle
                           after one, demand mode ending quota rules at once, over flag
                           two cycles after a quota change in both directions, quota
                           change in a start cycle, with the model of ``t_quota``
act_lag                    ACTs back to back to different banks and domains, in interval
                           start and period restart cycles, with budgets and quotas
                           reached; ``o_act_lag`` checked in every cycle of every test
                           against a model of section 4.3, every set pulse in the last
                           cycle of its bank's lag
=========================  ===================================================================

9 Limitations
=============

The postponement limit is guaranteed only when tREFI is at least the window W
of section 2.2, or when W is at most 2 x tREFI and P is at least 1.

A row opened for a write in read mode can defer the refresh of its rank until
the refresh is forced, which then closes the row before its column (section
2.1). A domain whose only ACT of an interval goes to such a write can lose it in
that interval.

The per-rank bound of section 3.2 is checked by assertions in simulation. The
formal proofs cover the first RFM on the subchannel only.

The activation cap relies on tRP being at least three cycles, so that a bank
closed by a PRE is blocked before its next ACT can be picked.

The 63 cycles of the requirements are met at the default timing set with a
stop bound of at most 34. A longer CWL + tWR or tRP lowers that stop bound by
the same number of cycles, and section 3.2 gives the bound at other timing
values.

The mode switch tests of ``tb_hz_prac`` let the testbench act as both
sequencers, so the 63-cycle bound after a switch to demand mode is checked
against the testbench's RFM timing and not against ``hz_refresh``. At the top
level, ``prd_switch_demand`` and ``prd_switch_periodic`` switch the mode with an
ALERT in force at stop bounds of 0, 16 and 34. ALERT_n falls 5, 8, 20, 40 or 60
cycles before the boundary for the switch to demand mode and 5, 18, 28 or 58
cycles before it for the switch to periodic mode, and not every pair of stop
bound and offset is run.

The heavy-hitter pipeline of the full size has been timed only before
placement. ``hz_prac`` meets the clock with +1,557.5 ps in the full-size
synthesis of revision 4e4651a (Synthesis and timing, section 2), and the small
build of ``hz_prac`` passed its layout checks on the final RTL (Synthesis and
timing, section 4.3). An earlier standalone Yosys and OpenSTA run of ``hz_prac_hh`` at the slow
corner, with no buffer insertion, showed 0.70 ns of logic after the bank select
on its worst path, the 64-to-1 read of a bank's entries and the row compare. The
bank select register drives about 1,500 loads and relies on the buffering of
placement, which neither run includes.
