=========
Scheduler
=========

1 Design
========

``hz_sched`` picks one column command (slot 0) and one row command (slot 1, ACT or PRE) per cycle
from the 64-entry read queue and the 32-entry write queue. The pick takes two registered stages.
Stage 1 evaluates every entry for the bus cycle three cycles ahead and registers its eligibility and
class bits. Stage 2 masks the candidates against its own previous grants, selects the highest
non-empty class and the oldest entry inside it with the age matrix, and registers the grant. A grant
carries only the queue, the entry index and one command bit. The issue stage reads the command fields
of the granted entry.

The unit is split as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``hz_sched``
     - Glue of the stages, direction and credit inputs, the starvation bound assertion
   * - ``hz_sched_grant``
     - Stage 2 of both queues, the row pick across the queues, grant registers
   * - ``hz_sched_bank``
     - Per-bank permissions for the issue cycle, in-flight masks of bus cycles t and t+1, the
       four-activate window, the hit cap
   * - ``hz_sched_elig``
     - Stage 1 of one queue: per-bank hit summaries, per-entry candidates and classes, queue
       summaries for direction and credit
   * - ``hz_sched_select``
     - Stage 2 of one queue: masks against the previous grants, classes, both picks
   * - ``hz_sched_pick``
     - Highest class, then the oldest entry by the age matrix, as one-hot and index
   * - ``hz_sched_head``
     - Head of the starving entries across both queues, its successor, the banks that stage 2
       keeps for them, and the age order of each (domain, bank) pair across the queues
   * - ``hz_sched_dir``
     - Read and write direction
   * - ``hz_sched_credit``
     - Credit counters per domain, instantiated once for column credit and once for activation
       credit

2 Pipeline
==========

The cycle numbering of the unit contract applies. The following table gives the path of a command
on the bus in cycle t+3.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - t
     - Stage 1 reads the queue entries, the readiness vectors (which cover the bus up to t-1), the
       blocks, the issued bus of cycle t and the grant registers (bus t+1), and registers per entry
       the candidate, starving, credit, activation credit and auto-precharge bits.
   * - t+1
     - Stage 2 masks against the grant registers (bus t+2), picks, and registers ``o_col_grant`` and
       ``o_row_grant``. ``i_maint_reserve`` and ``ctrl.enable`` gate the grants here.
   * - t+2
     - The issue stage assembles the slots from the grants.
   * - t+3
     - The commands are on the bus.

Credits are charged from the grant registers, one cycle before the bus. A grant is never dropped,
so these counts equal the counts of issued column commands and ACTs.

3 Candidates
============

3.1 Conditions
--------------

Stage 1 makes an entry a candidate under the following conditions. Every condition reads the
entry's bank and the rank of that bank.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Command
     - Conditions
   * - Column
     - pending, row hit, same-block order met, entry of the current direction, ``i_bank_ready.rd``
       (``.wr``), bank open, no column block on the rank, no bank block, neither the head nor the
       hit cap taking the bank, not masked in flight
   * - ACT
     - pending, bank closed by the entry's own state and by ``i_bank_open``, not throttled,
       ``i_bank_ready.act``, bank not in the activation lag, ``i_act_stop`` low, no ACT block on the
       rank, no bank block, not masked in flight, the entry is the head if the bank is the head's,
       and the pair order
   * - PRE
     - pending, row miss, not throttled, ``i_bank_ready.pre``, bank not in the activation lag, no ACT
       or column block on the rank, no bank block, no column or row command to the bank in flight,
       the row-hit-first rule, the bank does not hold the row of a head that hits, and the pair
       order

The row-hit-first rule lets a PRE through only when the bank holds no pending hit of the current
direction, when the head (section 7) is a miss in that bank, or when the hit cap is reached, and in
the last two cases only while activations are not blocked. The head or the cap then masks the
column candidates of the bank, so the two slots of one cycle never meet on a bank. Other starving
entries follow the row-hit-first rule like any entry.

A bank is in the activation lag (``i_act_lag``) from the cycle after an ACT to it is on the bus
until the activation budgets and periodic quotas have counted that ACT, four cycles in all
(Refresh, RFM and ALERT Back-Off, section 4.3). An entry shows its pair's throttle one cycle after
that, so no row command reaches the bank while the ACT may have been its pair's last allowed one
without the pair being held. Otherwise, with a tRAS or tRC of under seven cycles (56 nCK), a PRE
of another request of the same pair could close the row before its request is served, or a second
ACT of the pair could pass its limit. At the reset timing tRAS alone keeps a PRE out of the lag.
The lag holds row commands of every domain to the bank.

The hit cap limits the hits that an open row serves ahead of a waiting miss. A counter per bank
counts the column grants to the bank in which a miss of the current direction was waiting in it,
and every row grant to the bank clears it. A miss waits when it is pending, not throttled and not
held by the pair order. During write prep (section 5) a write miss also counts in read mode.
Once the count reaches ``HIT_CAP`` = 8, the grant of the cycle included,
the bank's PRE is let through for as long as a miss waits, unless the bank holds the row of a head
that hits. Without the cap, a domain that keeps hits to one row queued would hold the row against
the misses of every other domain in that bank until they starve. Each PRE of the cap follows at
least ``HIT_CAP`` served column commands, so misses to different rows cannot close each other's
rows without progress.

The pair order keeps the requests of one domain to one bank in age order across the two queues. An
entry's row command is held while an older entry of the same domain and bank in the other queue is
pending and either hits or needs an ACT and is not throttled. Otherwise a younger read could close
an older write's row, or take the single ACT of the pair's budget at each release, because the
row pick prefers the current direction. The relation between the queues is read from the order
matrix of section 7.1, with an entry that enters in the same cycle as the younger. The head is never
held, and an entry held by the pair order is stuck (section 5), so it moves no trigger and holds
back no activation credit.

Stage 2 drops a PRE or an ACT of these candidates that would close the row or take the closed bank
of an entry that can be the head in the grant cycle (section 7.1).

A column command carries auto-precharge (RDA, WRA) when no other pending entry of either queue hits
the bank in the stage 1 cycle. A hit whose own column command is on the bus or granted is not
counted, so the last hit of a run can still close the row. Hits of the other direction are counted
on purpose. They keep the row open for the next turn at no cost to the current direction, because
the row-hit-first rule looks only at hits of the current direction and a miss may still precharge
the bank. Counting only the current direction would close rows more often.

3.2 Classes
-----------

The column pick serves only candidates of the direction that stage 1 saw. Its classes are given
below, highest first. Inside a class the oldest entry wins.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Class
     - Column candidates
   * - 0
     - starving
   * - 1
     - domain with credit, entry in the rank of the previous column command
   * - 2
     - domain with credit
   * - 3
     - entry in the rank of the previous column command
   * - 4
     - any

The row pick uses activation credit (section 6) in place of column credit. Its classes are given
below, highest first.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Class
     - Row candidates
   * - 0
     - the head
   * - 1
     - starving
   * - 2
     - domain with activation credit
   * - 3
     - any, but only while no domain with activation credit has live row work

Each queue picks its best row candidate. The higher class wins, and in a tie the queue of the
current direction wins, or the write queue during write prep (section 5).
Only the head's queue can offer class 0.

When the head is a column candidate but the previous column grant masks it (another rank, the same
bank group or the other direction), stage 2 grants no column command in that cycle. Otherwise a
stream of hits on one rank would take every slot, because a rank switch needs one cycle without a
column grant.

4 In-flight masks
=================

Readiness in cycle t covers the bus up to t-1, so commands on the bus in t, t+1 and t+2 are masked
here. Stage 1 masks against the issued bus of cycle t and the grant registers (bus t+1). Stage 2
masks against the grant registers of its own cycle (bus t+2). The masks are listed below by the
command in flight.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - In flight
     - Masked at a gap of one cycle (stage 2)
     - Masked at two or three cycles (stage 1)
   * - column command
     - every column command except one to the same rank, same direction and another bank group;
       every row command to the bank
     - the same entry; PRE to the bank
   * - RDA or WRA
     - as above
     - every command to the bank
   * - WR or WRA
     - as above
     - RD to the rank; WR to the bank group
   * - ACT or PRE
     - every command to the bank; ACT to the same bank group; ACT to the rank when ACTs to that rank
       were on the bus in t-1 and t and are granted for t+1 and t+2
     - every command to the bank
   * - PREA, REFab, RFMab
     - (covered by the sequencer's blocks)
     - every command to the rank, bus cycle t only
   * - PREsb, REFsb
     - (covered by the sequencer's blocks)
     - every command to the bank set, bus cycle t only

``hz_sched`` has no timing input, so the masks assume the timing limits below. Every longer rule
between column commands (tCCD_L_WR, tWTR with CWL) is masked for the whole window.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Largest value the masks allow (nCK)
   * - tCCD_S, tRRD_S
     - 8
   * - tCCD_L, tRRD_L, tRTW, t_rdrd_dr, t_wrwr_dr, t_rdwr_dr, t_wrrd_dr
     - 16
   * - tFAW
     - 40

5 Direction
===========

The scheduler starts in read mode and reports the current direction on ``o_write_mode``. Each
direction is held for at least ``MODE_HOLD`` = 16 cycles after a switch. While ``ctrl.enable`` is 0
the direction is read and nothing is granted.

The triggers count only live entries. An entry is live when it is pending, its same-block order is
met, and it is not stuck. It is stuck when it is throttled and not a row hit, when its rank has a
column block or its bank a bank block, or when it is not a row hit and ``i_act_stop``, the rank's
ACT block or the pair order (section 3.1) holds its row command. The write count is the number of
pending write entries that are not stuck, so throttled writes that miss move no trigger.

A domain is at its write cap when ``i_wr_dom_at_cap`` is set for it, or when its pending writes plus
``ctrl.wr_full_margin`` exceed its ``wr_cap``. The second case covers a domain that stops a few
entries short of its cap because its next burst does not fit, so its AW is held while the
watermarks are never reached. A margin of 0 leaves only the first case. The switches are given
below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Switch
     - Condition
   * - read to write
     - the head is a write, or, with no head that is a read, any of: write count at least
       ``ctrl.wq_high``, the solo trigger (below), or ``ctrl.rd_idle`` cycles with no live read
       while a write is live
   * - write to read
     - the head is a read, or, with no head that is a write, any of: no live write while a read
       is live, the end of the turn (below) in a solo turn, or, in any other turn, write count at
       most ``ctrl.wq_low`` and either no live urgent write and no domain at its write cap with a
       live write, or a read live and none of these writes a hit

The head alone sets the direction while it exists, so starving entries of the other direction wait
for their turn as the head.

Inside its hold time, write mode ends once a read is live and the head is not a write, if no write
is live or a solo turn has reached its end. The rest of the hold would leave the data bus idle, and
the turnaround that the hold protects has been paid. The end of a solo turn is not taken in its
first cycle, in which the summaries of its set are not registered yet.

The solo trigger is a live urgent write that hits, or a live write that hits of a domain at its
write cap while the debt (below) is paid, and it fires only when the trigger gap has run out. A
write turn that was started only by the solo trigger is a solo turn. It costs the other domains two
turnarounds, so most solo turns start a gap of ``TRIGGER_GAP`` = 16 x ``MODE_HOLD`` = 256 cycles
when they end. The watermarks, the read idle time and the head are not affected by the gap.

Write prep holds in read mode while ``ctrl.enable`` is set, no gap runs, and either a live urgent
write exists or a domain at its write cap has a live write and the debt is paid. During write prep
the write queue wins ties of the row pick (section 3.2) and the write misses of every domain count
for the hit cap (section 3.1), so the rows of these writes open while reads move data and the solo
trigger finds a hit. The tie does not raise a row class, so the writes of a domain of weight 0,
which never has activation credit (section 6), open their rows only in cycles in which no domain
with credit has live row work.

When a solo turn starts, the pending writes of every domain at its write cap are recorded as the
turn's set. The turn reaches its end once none of the following holds:

* a write of its set or an urgent write is a live hit,
* a write of its set is live in a bank to which the turn has granted no write yet, and the turn has
  served a write of its set within the last ``STALL_LIMIT`` cycles (below),
* no read is live while a write of its set or an urgent write is.

Rows of other banks open while the turn moves data, but a miss behind a write of the turn in its own
bank waits out the write recovery, tRP and tRCD (about 29 cycles at the reset timing), so that miss
goes to a later turn. Writes that miss in one bank are therefore served one per turn, each turn as
long as its column command and the pipeline, with the turnarounds around it. The cap and the low
watermark do not extend a solo turn, so the writes that a domain refills during the turn wait for
the next one. A solo turn in which the write count reaches ``ctrl.wq_high`` continues as a
watermark turn and starts no gap.

A solo turn starts the gap when it ends, unless a write of its set is still pending and either the
turn served none of its set, a read is the head, or a write of its set is pending, not live and not
throttled (held by a block, ``i_act_stop``, the pair order or its same-block order). Those writes start the next turn once the debt is paid, their domain is still at
its cap and one of them hits, because a gap would add a whole ``TRIGGER_GAP`` to their wait. Writes
held by their throttle, which holds them to the next interval anyway, and writes that miss behind a
write of the turn in their bank wait for the gap.

A domain at its write cap also pays for the time of its solo turns. Every charged cycle of a solo
turn adds the sum of the weights of the domains with a live read or write to a debt, and every cycle
outside a solo turn pays back the sum of the weights of the domains that were at their cap with a
live write when the last one started. The cap trigger waits until the debt is paid as well as for
the gap, so for every charged cycle of its solo turns a domain of weight w waits at least W / w
cycles, where W is the live weight. A turn of 30 cycles by one domain of weight 1 beside three
readers of weight 1 is paid in 120 cycles, inside the gap. Beside three readers of weight 8 it is
paid in about 750 cycles. The urgent trigger waits only for the gap, and a set whose domains all
have weight 0 adds no debt.

A cycle is charged unless the turn has served none of the writes of its set for ``STALL_LIMIT`` (2 x
``MODE_HOLD``, 32 cycles), counted from the start of the turn or from its last served write. A write
is held that long by a refresh or an RFM of its rank, whose time the domain did not cause (tRFC1,
tRFCsb and tRFM are 104, 46 and 123 cycles at the reset timing), while the bank rules in the way of
one write add up to less (tRAS, tRP and tRCD are 12, 6 and 6 cycles). A refresh or RFM blocks the
columns of its rank, so the writes of the set are stuck and the turn ends while a read is live.
After ``STALL_LIMIT`` cycles without a served write, a write of the set in a bank that the turn has
not written no longer holds the turn either.
Charging such a stall would push the next turn out by W / w times tRFC1, about 400 cycles for W / w =
4. The charge resumes with the next write that the turn serves.

A domain that keeps itself at its write cap therefore takes at most one turn from the others every
256 cycles, or every time its debt is paid if that is longer, after each turn that served its set,
unless the turn ended for a read head or with a write of its set stuck. When the debt is paid inside
the gap, each of its writes is served within the rest of one turn, the gap and the next turn, unless
a block or the head intervenes or it misses behind a write of the turn in its bank, each of which
adds a gap. Ending the turn as soon as the domain falls below its cap
would serve only part of its writes and leave the rest for one or two further gaps. The starvation bound of section 7 is not changed, because the head still sets the direction
over a solo turn.

6 Shares
========

Each domain has two credit counters of ``WEIGHT_W`` bits, both loaded from its weight. A column
grant costs its domain one column credit, and an ACT grant costs one activation credit. The column
credit orders the column pick and the activation credit orders the row pick (section 3.2).

Each set of counters reloads on its own, when no domain with live work has credit left, and both
reload at every ``i_interval_start``. The reload test and the credit outputs are computed from
registers. Stage 1 sees the credit left after the grant in its cycle and after a reload in its
cycle. Stage 2 removes the credit that its previous grant used up, and a reload in the stage 2 cycle
gives every domain of non-zero weight credit again. A domain whose weight is set to 0 loses the
credit it holds in the first cycle in which the new weight is live, so a domain of weight 0 never
has credit.

For the column credit, live work is a live entry of the current direction (section 5). Bank timing
and bank state do not count, so a backlogged domain whose reads wait for tRCD or for an ACT still
holds back the reload.

For the activation credit, live row work is a live entry of the current direction that is not a row
hit and whose bank is not waiting on itself. A bank waits on itself when it is open and its PRE is
not ready, is in the activation lag or is held by the row-hit-first rule, or when it is closed and
cannot take an ACT, for its own timing or the activation lag, while another closed bank of its rank
can. Rank rules such as tFAW and tRRD therefore still count as
waiting work, but a domain whose requests queue behind one bank does not hold the other domains back
for a whole tRC. This per-bank state is registered in ``hz_sched_bank`` and is one cycle old.

The column pick is work conserving, so a domain without column credit is served whenever no domain
with credit has an unmasked candidate. The row pick is not. A domain without activation credit gets
no row command while a domain with activation credit has live row work, even when that work is not
yet ready. Each of its ACTs would otherwise take a bank and a share of the activation window from
the domains with credit, and with random reads the shares would drift towards equal (1.3 to 1 for
weights 3 and 1). The gate is a registered bit from stage 1, so it lags the last ACT of a round by
one cycle. A domain of weight 0 gets row commands only when no weighted domain has row work, or
through the starving class.

The exclusion of banks that wait on themselves keeps the gate from following a single-bank stream.
In the unit testbench, three random readers keep 0.88 of the bus beside a fourth domain that keeps
four reads to one bank queued, as they do without the gate. When those bank waits are counted as
row work, the readers keep 0.50.

The table below gives the share of column commands that the unit tests require of backlogged read
domains. The first row holds queue depths in proportion to the weights and rows that are often hit.
The other rows hold equal queue depths and random rows, so almost every read needs its own ACT.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Weights
     - Queue depths
     - Required share
   * - 3, 1
     - 42, 14
     - ratio 2.7 to 3.3
   * - 3, 1
     - 24, 24
     - weight over weight sum, times 0.95 to 1.05
   * - 2, 1
     - 24, 24
     - weight over weight sum, times 0.95 to 1.05
   * - 1, 1, 2
     - 16, 16, 16
     - weight over weight sum, times 0.95 to 1.05

The relative tolerance of the table holds in the unit testbench only. At the ports, with the
weights of the table and random rows, the share of each backlogged read domain is within 0.05 of
its weight over the weight sum, an absolute tolerance, so the weight-1 domain of weights 3 and 1
may get up to 0.30.

Note that domains which share open rows are not held to their weights. A domain without column
credit takes the column slots that the others cannot use, and its reads also hit rows that the
others opened. With equal queue depths and two rows per bank, weights 3 and 1 give a ratio well
below 3.

7 Starvation
============

7.1 Head
--------

An entry is starving once it has waited past its domain's threshold (``starving`` from the queue,
which is never set on a throttled entry). The queue counts the wait in ticks of 16 cycles of one
free-running counter, which keeps the wait of an entry to 13 bits. A new entry is given
STARVE / 16 + 2 ticks (integer division) and turns starving in the cycle after the last of them.
The first tick may come in any of the 16 cycles after the entry is written, so the entry turns
starving more than STARVE cycles and at most STARVE + 32 cycles after it is written. The 32 cycles
are the LAG term of the bound (section 7.2). An entry never waits longer than a newer entry of its
block behind it. Starving entries are served one at a time across both queues and all banks
through ``hz_sched_head``, which names one entry, the head.

The head is chosen in two registered steps. The first takes the oldest live starving entry of each
queue with its age matrix, leaving out the head itself and every entry whose column command is on
the bus or granted. The second compares the two with an order matrix of 64 by 32 bits, in which bit
(r, w) is set when read r entered before write w. The matrix is written when an entry's ``pending``
bit rises, and a read and a write that rise together are ordered write first, as in the queue. When
no head is held, the winner of the second step becomes the head, two cycles after it was first seen
starving.

The head is then kept until its column command is granted or it stops being live and starving. In
the cycle after its column grant the winner of the second step takes over, so no cycle passes
without a head while an entry is starving. An older entry that starts starving while a head is
held waits for that head. It does not take the head over, because the rows that the head has
opened or closed would otherwise be lost. The direction logic registers the next value of the head
register, so it sees each head in the same cycle as stage 1.

The head has the following rights. The other starving entries keep class 0 of the column pick and
class 1 of the row pick, but they never override the row-hit-first rule.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Head state
     - Rights
   * - any
     - sets the direction (section 5), wins the row pick (class 0), and holds the column slot
       empty for one cycle when the previous grant masks it (section 3.2)
   * - row miss
     - its bank is precharged despite queued hits, and the column candidates of the bank are masked
   * - bank closed
     - no other entry activates the bank
   * - row hit
     - no other entry precharges the bank

Stage 1 applies these rights to the head of its own cycle. Row commands that stage 1 picked before
an entry was the head are caught in stage 2. An entry can be the head in the cycle after stage 2
only if it is the next value of the head register or one of the two winners of the first step, so
``hz_sched_head`` registers the banks in which one of these entries hits and the closed banks that
one of them needs. Stage 2 drops a PRE to a bank of the first set and an ACT to a bank of the
second, except the commands of the head of the stage 1 cycle and the ACTs of those entries. A row
command on the bus in cycle t is therefore checked against every entry that is the head in cycle
t - 1. An entry that first becomes the head in cycle t can still find its row closed or its bank
opened to another row by a command on the bus in that cycle, and section 7.2 counts that case.

7.2 Bound
---------

The oldest pending request of domain d is served within the bound below, in cycles. Each DRAM rule
is rounded up to whole cycles and taken from the live timing registers. The values shown are those
of the reset timing set.

.. code-block:: text

   BOUND(d) = STARVE(d) + LAG + START + (RQ_DEPTH + WQ_DEPTH) * ENTRY + MAINT + ABO

   LAG      = 32
   START    = 2
   ENTRY    = max(TURN, ROW) + 1                                = 54 + 1                   =  55
   TURN     = MODE_HOLD + 6 + (CWL + 8 + tWTR_L)                = 16 + 6 + 10              =  32
   ROW      = 13 + ACT_LOSS + COL_LOSS + (CWL + 8 + tWR)
              + tRP + tRCD                                      = 13 + 5 + 7 + 17 + 6 + 6  =  54
   ACT_LOSS = max(1, tRRD_L, tFAW)                              = max(1, 2, 5)             =   5
   COL_LOSS = max(3, tCCD_L_WR)                                 = max(3, 7)                =   7
   MAINT    = (CWL + 8 + tWR) + BLOCK_COVER + tRP + tRFC1       = 17 + 3 + 6 + 104         = 130
   ABO      = 63 + (CWL + 8 + tWR) + 255 + tRP + 4 * tRFM       = 63 + 17 + 255 + 6 + 492  = 833

LAG pays for the tick count of the queue, because an entry turns starving up to 32 cycles after
its threshold has passed (section 7.1). START covers the two steps of the head after the entry
starts starving. From then on the heads follow each other without a gap.

ENTRY is the time from the first cycle of one head to the first cycle of the next, which follows
its column grant by one cycle. ROW covers a head that misses while a column command of another
entry to its bank is in flight. Stage 1 holds its PRE for 3 cycles until that command is on the
bus, the PRE and the ACT then take 4 cycles each from stage 1 to the entry state, and the column
command takes 2 cycles to its grant. ACT_LOSS pays for an ACT of another entry granted just before
the head's own. It masks the head's ACT for one cycle by its bank group, or for tRRD_L or tFAW
when these are longer. COL_LOSS pays for a column command of another entry granted in the cycle in
which the head's could be. After a write, stage 1 holds every write to the same bank group for
three cycles (section 4), and the DRAM holds it for tCCD_L_WR. The DRAM rules of the closing write,
tRP and tRCD follow. TURN covers a head of the other direction. The direction may have switched
just before the head was known, so the switch to the head's direction waits for MODE_HOLD, then 3
cycles pass until the last column command of the old direction is on the bus, one is lost to the
previous column grant and 2 pass to the grant. The two run at the same time, because the head's
row commands do not depend on the direction.

Each entry other than the waiting one is charged one ENTRY before it is served. An entry is the
head at most once before the waiting one, because a head that has been served leaves its slot to a
younger entry, and an entry younger than the waiting one is chosen only while the waiting one is
not yet seen by the first step. Another starving entry keeps class 0 of the column pick and wins
it against the head when it is older. The cycles that the head loses to that grant are charged to
the older entry, not to the head. The grant serves that entry, so it never becomes the head and
its own ENTRY is not spent otherwise. The waiting entry is therefore served within
START + (RQ_DEPTH + WQ_DEPTH) * ENTRY cycles of starving.

At the reset values the service term LAG + START + (RQ_DEPTH + WQ_DEPTH) * ENTRY + MAINT + ABO is
6277 cycles, so the bound is 7301 cycles for the default threshold of 1024. With every timing
register at its largest legal value (Hazelton-DMC interface specification, section 6.3) it is
127,973 cycles. ``a_starve_bound`` in ``hz_sched`` checks the bound per domain in simulation, from
the cycle in which the entry is pending. It computes the service term from ``i_timing``, an input
that only the assertion reads, and holds each wait to the largest term seen during that wait.

The terms are upper bounds. The DRAM rules of ROW and TURN are added to the pipeline cycles,
although stage 1 waits for the previous command and for the rule at the same time. A new head that
finds its row closed by a command on the bus in its first cycle (section 7.1) needs an ACT and its
column command, which ROW covers. The formal harness checks the bound at two small sizes and the
charge of other starving entries for single heads, with every DRAM rule at 0 (Formal verification,
section 4.2). The DRAM rules in ACT_LOSS and COL_LOSS rest on the argument above and on
``a_starve_bound`` in the top-level tests only.

A throttled entry is outside the bound until its next interval, so its wait restarts when the
throttle is released. The time in which its rank or bank is blocked for maintenance or an ABO
episode is not counted, and one maintenance operation and one episode are included once more for
the commands they hold in flight. ``a_starve_bound`` restarts the wait of every pending entry in
every cycle in which it is throttled and holds it in every cycle in which its rank or bank is
blocked.

An entry whose same-block order is not met cannot be the head. Its wait also contains the service
of the older entry of its block that it waits for, which is bounded by that entry's own domain. The
same holds for an entry whose row command the pair order holds. The older entry of its pair is of
the same domain and is served first.

The scheduler harness of the formal verification document counts the wait of a starving entry in
cooperative cycles only, in which every bank is ready for every command that its state allows and
nothing is throttled or blocked. STARVE, MAINT, ABO and every DRAM rule are then 0. LAG is 0 as
well, because the harness environment sets ``starving`` exactly at the threshold in place of the
tick count of the queue. The bound for N live entries is therefore START + N x ENTRY. The harness
counts the cycles from the first cooperative cycle in which the entry is starving up to and
including its column grant, and ``WAIT_BOUND`` is the largest count that the bound allows. The
terms are listed below.

.. code-block:: text

   WAIT_BOUND = LAG + START + (RQ_SLOTS + WQ_SLOTS) * ENTRY
   ENTRY      = max(TURN, ROW) + 1
   TURN       = MODE_HOLD + 6
   ROW        = 13 + 1 + 3 = 17
   START      = 2
   LAG        = 0

The table below gives the value at the harness hold time (``MODE_HOLD`` = 4), where TURN is 10 and
ENTRY is 18. The thresholds ``STARVE_0`` and ``STARVE_1`` and the number of banks ``BANKS_FV`` do
not enter the bound.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Harness size
     - Live entries
     - ``WAIT_BOUND``
   * - 1 read, 1 write
     - 2
     - 38
   * - 2 reads, 1 write
     - 3
     - 56
   * - 3 reads, 2 writes
     - 5
     - 92

The bound is reached only when enough entries are live. Every cycle that ROW adds to the pipeline
of a head is caused by another entry: a row of another entry left open in the head's bank, an ACT
or column command to that bank granted just before the head is known, and an ACT and a column
command of other entries that mask the head's own. At the two small harness sizes the waiting
entry and the heads take most of the live entries, so the longest waits stay well below
``WAIT_BOUND`` (Formal verification, section 4.2).

7.3 Periodic mode
-----------------

In periodic mode an entry is throttled while its (domain, bank) pair is at its periodic quota, or
while its domain is outside its rotation phase. The queue presents both through the same
``throttle`` bit, so such an entry is neither starving nor the head, moves no direction trigger, and
is outside the bound until the first RFM period of its rank in which it is released. From there the
bound of 7.2 applies with the same terms, and the quiet window before each scheduled command is a
block that is not counted.

With a rotation length of R periods of P cycles, a request that arrives just after its domain's
phase has ended is released at most (R - 1) x P cycles later, so its total wait is at most
(R - 1) x P + Q + BOUND(d), where Q is the quiet window. This holds when BOUND(d) fits in the part
of one phase period that is not quiet. Otherwise the request is throttled again at the end of the
phase and its wait starts again in the next phase of its domain. At the reset values (P = 682, Q =
32) BOUND(d) does not fit in one period, so the bound in periodic mode rests on the entry being
served inside its phase. ``a_starve_bound`` checks BOUND(d) within each stretch in which the entry
is released, because its wait restarts with every throttled cycle.

8 Verification
==============

The unit testbench (``dv/unit/hz_sched``) keeps its own queue model, bank state and command timing
model at nCK precision. It derives readiness from that model for the bus three cycles ahead, feeds
the grants through an issue stage model back onto the issued bus, and checks every command on the
bus against the timing rules, the bank state and the blocks. It also checks every grant (pending,
row hit, same-block order, direction, nothing granted twice, throttle, blocks, maintenance
reservation, enable), auto-precharge against the hits of the stage 1 cycle, row-hit-first (a PRE
with queued hits of the current direction only for a starving miss or after ``HIT_CAP`` column
grants to the row), and the wait of every entry against a service bound of its own, the threshold
plus, for every entry of the harness, the cycles of a write, a precharge and an activation rounded
up plus 4, plus 94 cycles.
That figure is an independent estimate, not the bound of section 7.2. Each test runs on seeds 1
and 2.

.. list-table::
   :header-rows: 1
   :widths: 20 65 15

   * - Test
     - Scenario
     - Result
   * - random_mix
     - mixed traffic of four domains with random blocks, ACT stops, reservations and throttles,
       then a drain
     - pass
   * - random_read
     - random reads of four domains, column utilization measured (92 percent)
     - pass
   * - starve_stress
     - thresholds of 40 to 100 cycles under heavy mixed traffic, then a drain
     - pass
   * - oldest_first, act_oldest
     - eight candidates of one class, columns and ACTs granted in age order
     - pass
   * - auto_pre
     - three hits to one row (one RDA), a read hit beside a queued write hit (no RDA)
     - pass
   * - row_hit_first
     - a miss waits for seven queued hits, takes the bank after eight of sixteen queued hits,
       and after eight hits while hits keep arriving
     - pass
   * - head_row_kept
     - a read hit becomes the head in the cycles after the write head that opened its row is
       served, while write mode still lets the miss of a younger read precharge the bank, with
       readiness from the bank state alone; no row command reaches the bank before the read's
       column command
     - pass
   * - dir_high, dir_urgent, dir_starve, dir_cap, dir_idle
     - each write-mode trigger alone, and the return at the low watermark
     - pass
   * - dir_cap_turn
     - six writes of one domain beside a read backlog, at its cap through the margin, all served in
       one solo turn
     - pass
   * - dir_cap_share
     - six writes of a domain of weight 1 beside a reader of weight 30, served in one solo turn,
       then six more at its cap, whose turn waits at least 30 times the length of the first
     - pass
   * - dir_no_write
     - writes behind an older read to their block, return to read mode and no deadlock
     - pass
   * - dir_throttled
     - throttled writes above the high watermark, no direction change
     - pass
   * - dir_cap_ready
     - three writes of a domain at its write cap miss in one bank that is held not ready beside a
       read backlog, and no write mode follows in 300 cycles. After the release they are served in
       three turns, each of which starts with one of them a hit and serves that write alone. A
       capped write then wins the row pick tie against reads of the same class in read mode, loses
       it while the trigger gap runs, and its turn starts at least ``TRIGGER_GAP`` cycles after the
       last
     - pass
   * - dir_turn_bank
     - a solo turn whose set holds a hit and a miss in one bank and misses in two banks that wait
       for tRC. The misses of the other banks are served in the turn, and the miss behind the hit is
       left for a later turn, which starts with that write a hit after the trigger gap. The case
       runs with weights of 0, which make no debt, and with weights 40 and 1 for the reader and the
       writer, where the later turn starts once the debt of 41 per cycle of the first turn is
       repaid, within a margin of two turn cycles and 100 cycles
     - pass
   * - dir_turn_stall
     - a solo turn whose other write is in a bank held not ready, beside a read backlog, ends at
       least ``STALL_LIMIT`` and at most ``STALL_LIMIT`` + 4 cycles after its last served write
     - pass
   * - share_3to1
     - weights 3 and 1 with a third domain holding a write that never becomes eligible, ratio 3.07
       and 3.08
     - pass
   * - share_3to1_equal
     - weights 3 and 1, equal queue depths of 24, random rows, shares 0.747 and 0.253, column
       utilization 89 percent
     - pass
   * - share_2to1
     - weights 2 and 1, equal queue depths of 24, random rows, shares 0.662 and 0.338, column
       utilization 90 percent
     - pass
   * - share_1to1to2
     - weights 1, 1 and 2, equal queue depths of 16, random rows, shares 0.257, 0.256 and 0.487,
       column utilization 90 percent
     - pass
   * - share_rowhit
     - three domains stream hits to one row per bank group while a fourth reads other rows of the
       same banks with a threshold of 256, no stream waits past its threshold and the misses are
       served
     - pass
   * - disable
     - no grant while ``ctrl.enable`` is 0, service after it is set
     - pass
   * - pair_order
     - a write queued ahead of eight reads of its pair, with one ACT per interval of 200 cycles,
       takes the first ACT and is served in the first interval, then one read per interval; a
       read queued ahead of writes of its pair takes the bank's ACT in a write turn
     - pass
   * - starve_bound_live
     - every timing register at its largest legal value, one read whose bank is held not ready
       for 9,000 cycles; the service term of ``a_starve_bound`` equals the formula of section 7.2
       and the assertion stays quiet
     - pass
   * - starve_bound_reset
     - the same read at the reset timing for 7,400 cycles; ``a_starve_bound`` must fire (seed 1)
     - pass

Maintenance commands on the issued bus and ``i_interval_start`` are not driven by the testbench.

9 Implementation
================

``make synth`` of revision 4e4651a, the final RTL, gives
``hz_sched`` 4,572 registers and +529.6 ps of worst register slack at the slow corner before
placement (Synthesis and timing, section 2). The head register and the kept banks of stage 2
(section 7.1) are kept off the pick paths of stage 2, which read the kept banks from registers with
one bank lookup per entry beside the existing masks.

The pair order (section 3.1) compares the domain and bank of every read with those of every write,
64 by 32 comparisons of 10 bits, and reads the order matrix of ``hz_sched_head``. Its result enters
only the stage 1 registers and the live summaries, so stage 2 is unchanged. The hit cap adds 64
counters of 4 bits, read from registers, and a per-bank miss summary of each queue beside the hit
summaries. Both are in the figures above.

The direction control of section 5 keeps a record of the banks written in the current turn, one bit
per bank, and looks up the bank of every write entry in it. That lookup, the hit summaries of the
turn's set and of the capped domains' writes are registered before they steer the direction, so
their one-cycle lag is covered by the first cycle of a turn, in which the end rule of the turn is
not taken. These are in the figures above as well.
