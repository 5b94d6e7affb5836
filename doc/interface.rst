=====================================
Hazelton-DMC interface specification
=====================================

1 Overview
==========

Hazelton-DMC is a memory controller for one DDR5 subchannel (32 data bits, two ranks of eight bank
groups with four banks each, 64 banks in all). It accepts 512-bit AXI4 traffic from up to 16
isolation domains, issues decoded DDR5 commands on two command slots per controller cycle, and moves
data over a DFI-style 1:8 interface. Registers are reached over APB4.

The controller runs from one clock (``i_clk``, 350 MHz nominal) under one synchronous active-low
reset (``i_rst_n``). One controller cycle is 8 nCK of the DDR5-5600 command clock. ``i_alert_n`` is
the only asynchronous input and is synchronized inside the block.

The domain of every AXI request is carried in AxUSER. Every activation, ALERT stall and RFM of a
demand episode is accounted to a domain, and each domain has its own queue caps, bandwidth weight,
starvation threshold and activation budget.

2 Ports
=======

2.1 Clock and reset
-------------------

The block has one clock and one reset.

=============  =====  =====  ====================================================================
Port           Dir    Width  Description
=============  =====  =====  ====================================================================
``i_clk``      in     1      Controller clock
``i_rst_n``    in     1      Synchronous reset, active low
=============  =====  =====  ====================================================================

2.2 AXI4 slave
--------------

The AXI4 slave port follows the AMBA AXI4 protocol. The following table lists its signals. Ports
that the controller ignores are listed so that an integrator can tie them off.

=======================  =====  =====  =========================================================
Port                     Dir    Width  Description
=======================  =====  =====  =========================================================
``i_axi_awvalid``        in     1      Write address valid
``o_axi_awready``        out    1      Write address ready
``i_axi_awid``           in     8      Write ID
``i_axi_awaddr``         in     40     Write byte address
``i_axi_awlen``          in     8      Burst length minus one
``i_axi_awsize``         in     3      Bytes per beat, log2
``i_axi_awburst``        in     2      FIXED, INCR, WRAP
``i_axi_awlock``         in     1      Exclusive access (answered OKAY, see 3.3)
``i_axi_awcache``        in     4      Ignored
``i_axi_awprot``         in     3      Ignored
``i_axi_awqos``          in     4      Ignored
``i_axi_awregion``       in     4      Ignored
``i_axi_awuser``         in     4      Domain
``i_axi_wvalid``         in     1      Write data valid
``o_axi_wready``         out    1      Write data ready
``i_axi_wdata``          in     512    Write data
``i_axi_wstrb``          in     64     Byte strobes
``i_axi_wlast``          in     1      Last beat of the burst
``o_axi_bvalid``         out    1      Write response valid
``i_axi_bready``         in     1      Write response ready
``o_axi_bid``            out    8      Write response ID
``o_axi_bresp``          out    2      Write response
``i_axi_arvalid``        in     1      Read address valid
``o_axi_arready``        out    1      Read address ready
``i_axi_arid``           in     8      Read ID
``i_axi_araddr``         in     40     Read byte address
``i_axi_arlen``          in     8      Burst length minus one
``i_axi_arsize``         in     3      Bytes per beat, log2
``i_axi_arburst``        in     2      FIXED, INCR, WRAP
``i_axi_arlock``         in     1      Exclusive access (answered OKAY)
``i_axi_arcache``        in     4      Ignored
``i_axi_arprot``         in     3      Ignored
``i_axi_arqos``          in     4      Ignored
``i_axi_arregion``       in     4      Ignored
``i_axi_aruser``         in     4      Domain
``o_axi_rvalid``         out    1      Read data valid
``i_axi_rready``         in     1      Read data ready
``o_axi_rid``            out    8      Read ID
``o_axi_rdata``          out    512    Read data
``o_axi_rresp``          out    2      Read response
``o_axi_rlast``          out    1      Last beat of the burst
=======================  =====  =====  =========================================================

2.3 APB4 slave
--------------

The register file is an APB4 slave on ``i_clk``. It inserts no wait states, except in an access
whose setup phase fell in reset (6.1).

=======================  =====  =====  =========================================================
Port                     Dir    Width  Description
=======================  =====  =====  =========================================================
``i_apb_psel``           in     1      Select
``i_apb_penable``        in     1      Access phase
``i_apb_pwrite``         in     1      Write
``i_apb_paddr``          in     12     Byte address
``i_apb_pwdata``         in     32     Write data
``i_apb_pstrb``          in     4      Write byte strobes
``i_apb_pprot``          in     3      Ignored
``o_apb_pready``         out    1      Ready (see 6.1)
``o_apb_prdata``         out    32     Read data
``o_apb_pslverr``        out    1      Error (see 6.1)
=======================  =====  =====  =========================================================

2.4 Command slots
-----------------

Each controller cycle carries up to two DDR5 commands. Slot 0 (``o_cmd0_*``) carries only column
commands at phase 0. Slot 1 (``o_cmd1_*``) carries only row and maintenance commands at phase 4.
All slot outputs are registered, and ``o_cmdn_valid`` is also gated by ``i_rst_n``. The following
table lists the fields of slot ``n``.

===========================  =====  =====  ====================================================
Port                         Dir    Width  Description
===========================  =====  =====  ====================================================
``o_cmdn_valid``             out    1      A command is present
``o_cmdn_type``              out    4      Command type (table in 4.1)
``o_cmdn_rank``              out    1      Rank
``o_cmdn_bg``                out    3      Bank group
``o_cmdn_ba``                out    2      Bank within the bank group
``o_cmdn_row``               out    16     Row (ACT)
``o_cmdn_col``               out    10     Column, bits [3:0] zero (RD, RDA, WR, WRA)
``o_cmdn_phase``             out    3      nCK within the cycle at which the command starts
``o_cmdn_trace_valid``       out    1      The command is charged to a domain
``o_cmdn_trace_domain``      out    4      Domain charged (valid with ``trace_valid``)
===========================  =====  =====  ====================================================

2.5 DFI-style data
------------------

Write and read data move one 64-byte burst per cycle. The latencies are programmed in the
``T_WRDATA`` and ``T_RDDATA_EN`` registers (6.3).

=========================  =====  =====  ======================================================
Port                       Dir    Width  Description
=========================  =====  =====  ======================================================
``o_dfi_wrdata_en``        out    1      Write data valid, ``T_WRDATA`` cycles after its WR
``o_dfi_wrdata``           out    512    Write data
``o_dfi_wrdata_mask``      out    64     Byte mask, 1 masks a byte
``o_dfi_rddata_en``        out    1      Asserted ``T_RDDATA_EN`` cycles after each RD or RDA
``i_dfi_rddata_valid``     in     1      Read data valid, one burst per cycle, in command order
``i_dfi_rddata``           in     512    Read data
=========================  =====  =====  ======================================================

2.6 ALERT and domain status
---------------------------

The following table lists the remaining ports.

=========================  =====  =====  ======================================================
Port                       Dir    Width  Description
=========================  =====  =====  ======================================================
``i_alert_n``              in     1      DDR5 ALERT_n of both ranks, asynchronous, active low
``o_rd_domain_full``       out    16     The domain has two or fewer free AR slots
``o_wr_domain_full``       out    16     The domain's free write allowance is below
                                         ``WR_FULL_MARGIN``, one of its (domain, bank) pairs is
                                         at its activation budget, or fewer than three of the
                                         eight AW slots (3.4) are free. Periodic quotas and
                                         phases do not set it.
=========================  =====  =====  ======================================================

Both status vectors are registered and show the state left by the transfers up to the previous
cycle. An upstream regulator that withholds the requests of a domain whose bit is set never finds
ARREADY or AWREADY held by that domain. The promise allows for a regulator that decides one cycle
ahead: a request presented in cycle ``c`` is taken in cycle ``c`` when its domain's bit was clear in
cycle ``c - 2``, so a request presented in the cycle after its bit was set is still taken.

Four AW cases are outside the promise, because the status cannot show them:

* an AW whose beats, added to those of the domain's AWs accepted in cycles ``c - 2`` and
  ``c - 1``, exceed ``WR_FULL_MARGIN``,
* an AW that finds fewer free write queue entries than its beats, because the entries are shared
  by all domains and other domains hold them (3.4),
* a good AW presented while a long burst streams or in the two cycles after its last W beat, long
  by the write cap live at its AW handshake (3.4),
* an AW presented in cycles ``b + 1`` to ``b + 3``, where ``b`` is the cycle of a copy to the live
  set (6.6) that lowers its domain's ``WR_CAP``, or the access phase of a write that raises
  ``WR_FULL_MARGIN``.

A regulator that keeps the write caps of the enabled domains within the 32 write queue entries and
sends bursts of at most ``WR_FULL_MARGIN`` beats meets only the last two cases, and the last one
only when it changes these registers.

3 AXI4 behaviour
================

3.1 Address map
---------------

The byte address selects DRAM coordinates as shown below. Consecutive 64-byte blocks rotate through
the bank groups.

===========  ========================================
Bits         Field
===========  ========================================
[5:0]        Byte within the 64-byte block
[8:6]        Bank group
[14:9]       Column burst index (column bits [9:4])
[16:15]      Bank
[17]         Rank
[33:18]      Row
[39:34]      Must be zero (DECERR otherwise)
===========  ========================================

3.2 Bursts
----------

INCR, WRAP and FIXED bursts of up to 256 beats are supported, and so are narrow transfers (AxSIZE
below 6). Every beat is one access to the 64-byte block that holds its address, so a narrow INCR
burst that stays inside one block makes several accesses to it. Only the byte lanes of a narrow
write beat that its strobes enable are written.

3.3 Responses
-------------

The response of a burst is decided at address acceptance and is the same for every beat. The
following table lists the error cases in priority order.

=========  ====================================================================================
Response   Cause
=========  ====================================================================================
DECERR     An address bit above bit 33 is set in the start address, or an INCR burst runs past
           the end of the 16 GiB space
SLVERR     The domain is disabled (``DOM_CTRL.ENABLE`` = 0)
SLVERR     Reserved burst type (AxBURST = 3)
SLVERR     WRAP with a length other than 2, 4, 8 or 16 beats
SLVERR     AxSIZE above 6 (more than 64 bytes per beat)
OKAY       Every other request, exclusive accesses included
=========  ====================================================================================

Exclusive accesses are answered OKAY, which tells the master that the exclusive access failed. An
error read beat returns zero data and keeps its place in its ID's order. An error write burst
consumes its W beats, writes nothing and gets its response in AW order. The burst length is taken
from AxLEN, and WLAST is not checked.

3.4 Admission
-------------

Each domain has four AR slots. ARREADY is high when the presented AR's domain has a free slot. The
controller splits accepted reads into beats one beat per cycle, round robin over the domains whose
read queue occupancy is below their read cap, so a domain that is at its cap or throttled stops
only itself. Among ARs with the same ID the split order is the acceptance order, whatever their
domains.

An AW is accepted only when its whole burst can be reserved, which is when both the domain's free
write allowance (``WR_CAP`` minus its queued and reserved write entries) and the write queue's free
entries cover the burst. WREADY then waits only for the AW.

A burst longer than the domain's write cap, or longer than the 32 entries of the write queue, is a
long burst. It is accepted only when all of the following hold:

* the domain has no queued or reserved writes,
* none of the domain's (domain, bank) pairs is at its activation budget,
* in periodic mode, in each rank that the burst covers, the domain is in its rotation phase, none
  of its pairs in that rank was at its periodic quota in the previous cycle, and the rank's RFM
  period has at least 2 x beats + ``PRD_QUIET`` cycles left.

Whether a burst is long is decided in the cycle of its AW handshake, under the write cap that is
live in that cycle. An AW that waits across an apply which lowers the cap can therefore be taken as
a long burst. The ranks that a burst covers are those of its start address and of the start
address plus AxLEN x 2^AxSIZE bytes, for every burst type. The time left in cycle c is the number
of cycles from c to the rank's next period start, both counted, so it is ``PRD_PERIOD`` in the
cycle after a period starts (6.7), when the new phase and the cleared quotas are in force. In that
first cycle a long burst may start whatever its length, so that a burst longer than the period
still starts. Quota, phase and the time left only delay long bursts and never set
``o_wr_domain_full``.

An accepted long burst streams through the write queue, WREADY following the free entries, and its
entries are exempt from the activation budget until its last W beat is accepted. The exemption does
not cover the periodic quota and the rotation phase (3.5), which bound the activations per bank
between scheduled RFMs. While it streams no other AW is accepted unless it is an error burst,
because a burst reserved behind the stream could otherwise take every entry that the stream needs.

The periodic condition keeps a stream from starting where its entries would be held. Such a stream
would stop on W with the write queue full of its held entries, and every write behind it on the W
channel would wait for its domain's next period in phase. A long AW that waits for its phase holds
the AW channel instead and takes no write queue entry. With one AXI port the AWs behind it still
wait, so a regulator that must keep other domains' writes moving presents a long burst only in its
domain's phase, or splits it to the write cap. A stream that is still running when its period ends,
or whose row is closed while its pair is at quota, is held like any other request and holds the W
channel until its domain is in phase with quota left. Note that a row is closed by auto-precharge
once no queued request hits it, and a stream whose W beats arrive one per cycle often leaves none,
so it can take one ACT per bank for each column burst. A stream is therefore held in mid-burst
when its domain's quota is below about beats / 8.

An accepted AW holds one of eight AW slots until its B handshake, and an AW that finds all eight in
use waits.

A read beat leaves its read queue entry once its data has left the read data buffer for the R
output stage, which holds up to four beats.

3.5 Ordering
------------

R beats of one ID are returned in acceptance order, and beats of different IDs may interleave.
RLAST marks the last beat of each burst. B responses are returned in AW order once every beat of the
burst is in the write queue.

Requests to one 64-byte block are performed in the order in which they entered the queues. Reads
enter the queue when they are split into beats and writes when their W beat is accepted, so the
outcome seen at the port is as follows.

=========================================================  ========================================
Case at the port                                           Outcome
=========================================================  ========================================
Read AR accepted after the B of a write to its block       Returns that write's data or later data
Read R beat accepted before a write's AW handshake         Returns data without that write
Read and write to one block overlapping in time            Either outcome, the order is free
Two writes to one block                                    Performed in W acceptance order
Two reads to one block                                     Performed in queue order
=========================================================  ========================================

A write is performed with its byte strobes, so bytes that it masks keep their earlier value.

Throttled requests and their dependants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A queued request that needs an ACT is held (throttled) while its own (domain, bank) pair is at its
activation budget, while the pair is at its periodic quota, or while its domain is outside its
rotation phase in the request's rank. Each cause is cleared on its own, so a quota clear at a
scheduled RFM leaves a budget throttle in force until the refresh-interval boundary. A request
whose row is open in its bank needs no ACT and is never held. A held request never becomes
starving.

A held request with a dependant activates on the dependant's pair instead, so that another
domain's request ordered behind it by same-block order does not wait for the held domain. A pair is
held in a cycle when a request of that pair that needs an ACT would be held in that cycle by one of
the three causes. The exemption of a long write burst does not count for a dependant. The rule is
exact:

* The candidates of a request are the later requests to the same 64-byte block from other domains,
  counted in queue order (a write ahead of a read that enters in the same cycle), that enter while
  the request's column command has not issued. Error reads are never candidates. Every candidate
  is ordered behind the request, directly or through requests between them.
* A candidate that enters in cycle c is considered once, in cycle c + 1, against the pair states of
  cycle c + 2. It becomes the dependant when the request has no dependant, or when the dependant's
  pair is held and the candidate's pair is not. Otherwise it is dropped and never considered again.
  Two candidates of one cycle are considered in queue order, so the second is compared with the
  outcome of the first. The new dependant is in force from cycle c + 2, the second cycle after the
  candidate entered.
* While the request is held and the dependant's pair is not, the request is not held. Its PRE and
  ACT carry the dependant's domain in the trace field, and the ACT counts against the dependant's
  (domain, bank) pair and in the dependant's ``ACT`` counter.
* While the dependant's pair is held as well, the request stays held. It is released when its own
  pair or its dependant's pair is released, or from cycle c + 2 when a candidate that enters in
  cycle c with its pair not held replaces the dependant. A candidate that was dropped while the
  dependant's pair was free is not recalled when that pair becomes held later, so the request can
  be held while an earlier candidate's pair is free.
* A candidate of the dependant's own domain shares its pair, because the block fixes the bank, and
  never replaces it.
* The arrangement ends when the request's column command issues. The dependant's same-block link
  is satisfied by the column command of the request it names, as for every link.

The following table gives examples for a request R of domain 0 whose own pair is held, with
candidates A, B and C of domains 1, 2 and 3 that enter in that order in different cycles.

=====================================================  ============================================
Pair states                                            Pair charged for the ACT of R
=====================================================  ============================================
A free when considered, stays free                     Domain 1 from two cycles after A entered
A held when considered, B free when considered         Domain 2 from two cycles after B entered
A free, B free, A held later, C free when considered   None from A's hold, domain 3 from two cycles
                                                       after C entered
A held and B held when considered, A released later    Domain 1 from A's release
=====================================================  ============================================

A request that is not held always activates on its own pair, so domains gain no ACTs beyond their
own budgets by sharing blocks. The starvation wait of a held request starts again from its own
threshold in every cycle in which it is held (Scheduler, section 7.2). A request's starvation
threshold also never expires later than that of any later request to its block that entered after
the request was last held, so that the dependant's starvation bound covers the service of the
requests ahead of it.

4 Command interface
===================

4.1 Command types
-----------------

The following table lists the command encodings of ``o_cmdn_type``.

======  ======  ======  ======================================================================
Code    Name    Slot    Fields used
======  ======  ======  ======================================================================
0x0     NOP     none    None (``valid`` is low)
0x1     ACT     1       rank, bg, ba, row
0x2     PRE     1       rank, bg, ba
0x3     PREA    1       rank
0x4     PREsb   1       rank, ba (the bank in every bank group)
0x5     REFab   1       rank
0x6     REFsb   1       rank, ba (the bank in every bank group)
0x7     RFMab   1       rank
0x8     RD      0       rank, bg, ba, col
0x9     RDA     0       rank, bg, ba, col, with auto-precharge
0xA     WR      0       rank, bg, ba, col
0xB     WRA     0       rank, bg, ba, col, with auto-precharge
======  ======  ======  ======================================================================

A command in cycle ``c`` at phase ``p`` starts at nCK ``8c + p``. The CA encoder places a two-cycle
command at its phase and the next nCK, so slot 0 (phase 0) and slot 1 (phase 4) never overlap.
The two slots of one cycle never address the same bank. The trace field of ACT, PRE and column
commands names the domain of the request they serve. Maintenance commands (PREA, PREsb, REFab,
REFsb, RFMab) have ``trace_valid`` low. Fields that a command does not use are zero, and every
field of an empty slot is zero, except in the first cycle of reset, when the fields of the last
command can still show with ``o_cmdn_valid`` low.

4.2 Timing rules
----------------

Every DRAM timing rule is kept as a command-to-command spacing in nCK, with the values of the
timing registers (6.3). A rule of value ``T`` between a command at nCK ``a`` and a later command
at nCK ``b`` holds when ``b - a >= T``. The following table gives the spacings that are not named
directly by a register.

===============================  ==============================================================
Spacing                          Value
===============================  ==============================================================
WR to PRE, same bank             CWL + 8 + tWR
WR to RD, same rank              CWL + 8 + tWTR_S (other bank group) or tWTR_L (same group)
RD to PRE, same bank             tRTP
RDA implicit precharge           the later of RD + tRTP and ACT + tRAS, then tRP before ACT
WRA implicit precharge           the later of WR + CWL + 8 + tWR and ACT + tRAS, then tRP
Column to column, other rank     ``T_RDRD_DR``, ``T_WRWR_DR``, ``T_RDWR_DR``, ``T_WRRD_DR``
===============================  ==============================================================

tCCD_L applies between reads in one bank group, tCCD_L_WR between writes in one bank group and
tCCD_S between column commands of one rank in different bank groups. Each burst occupies 8 nCK
of the data bus, starting CL nCK after a read and CWL nCK after a write.

The maintenance commands follow these rules. REFab and RFMab need every bank of the rank closed
and keep every command from the rank for tRFC1 and tRFM, PRE and PREA included. REFsb needs its
bank set closed and keeps ACT, REFsb, REFab and RFMab from that set for tRFCsb. tRREFD separates a
REFsb from a later REFsb or ACT to another bank set of the same rank. PREA and PREsb start tRP on
every bank they cover, and REFab, REFsb and RFMab leave their banks closed. Every bank is closed
after reset.

5 Data and ALERT
================

5.1 Data
--------

A WR or WRA in cycle ``c`` has its data on ``o_dfi_wrdata`` with ``o_dfi_wrdata_en`` in cycle
``c + T_WRDATA``. A RD or RDA in cycle ``c`` asserts ``o_dfi_rddata_en`` in cycle
``c + T_RDDATA_EN``. The PHY returns read bursts on ``i_dfi_rddata_valid`` in command order, at any
latency after the enable. Read data that arrives with no read outstanding is dropped and sets
``STATUS.RD_UNEXPECTED``.

5.2 ALERT
---------

``i_alert_n`` passes through a two-flop synchronizer. In demand mode an ALERT starts an ABO
episode, in which activations stop after ``STOP_BOUND`` cycles and each rank receives ``RFM_COUNT``
RFMab commands. With a ``STOP_BOUND`` of at most 34 at the default timing, the first RFM after
``i_alert_n`` falls is on the command slots within 63 controller cycles. Each rank's first RFMab
meets the same bound, except that a refresh of the rank that is in progress or forced when the
episode starts, or an earlier RFMab still inside its tRFM, holds it until after that command's tRFC
or tRFM. A longer ``T_RP``, ``T_CWL`` or ``T_WR`` lengthens both bounds. Refresh, RFM and ALERT
Back-Off, section 3.2, gives the exact bound of each rank and of the subchannel and the timing
values for which it holds. Episodes that start before a rank's post-reset PREA has completed are
exempt, among them one whose ALERT is low when reset ends (7). The episode ends ``SETTLE`` cycles
after the last RFM's tRFM has expired on both ranks with ``i_alert_n`` high.
In periodic mode RFMs follow a fixed grid that no traffic can move, and ``QUIET`` must be at least
31 cycles at the default timing (Refresh, RFM and ALERT Back-Off, section 6.1.1).

6 Registers
===========

6.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. The following table gives the access
types used below.

======  ===============================================================================
Type    Behaviour
======  ===============================================================================
RW      Read and write
RO      Read only, writes are ignored without error
W1C     Write one to clear
W1S     Write one to set
CFG     Read and write while ``CTRL.ENABLE`` is 0. A write while it is 1 has no effect and
        gets PSLVERR.
SH      Shadow. Writes go to a shadow copy that the next apply point copies to the live set.
        Reads return the shadow copy.
CNT     Counter word, see 6.5
======  ===============================================================================

An address that is not listed gets PSLVERR, and its read data is zero. Reserved bits read as zero.
``PSTRB`` selects the bytes written, and the W1C, W1S and counter-clear writes act on byte lane 0
or on any write. ``PADDR[1:0]`` is ignored. A write to a read-only register or bit completes
without error and has no effect.

PREADY is high in every access phase except one that falls in the first cycle after reset, whose
setup phase was not seen. That access gets one wait state. Read data and PSLVERR are decided from
the register state in the setup phase. A write is in force from the cycle after its access phase.
Values that the units derive from CFG registers, such as the bank timing loads and the
forced-refresh window, follow up to four cycles later.

6.2 Control and status
----------------------

The following table lists the control and status registers.

=======  ============  ======  ==========  ===============================================
Offset   Name          Type    Reset       Fields
=======  ============  ======  ==========  ===============================================
0x000    CTRL          RW      0x0         [0] ENABLE, [1] REF_EN
0x004    APPLY         W1S     0x0         [0] APPLY, reads 1 until the apply point
0x008    MODE          SH      0x0         [0] PERIODIC
0x00C    STATUS        mixed   0x0         [0] ALERT_PERIODIC (W1C), [1] PRD_LATE (W1C),
                                           [2] RD_UNEXPECTED (W1C), [3] QUOTA_OVER (W1C, 6.7),
                                           [8] EPISODE (RO),
                                           [9] WRITE_MODE (RO), [10] PERIODIC_LIVE (RO),
                                           [11] APPLY_PENDING (RO)
0x010    SCHED         CFG     0x00040818  [5:0] WQ_HIGH (24), [13:8] WQ_LOW (8),
                                           [21:16] WR_FULL_MARGIN (4)
0x014    RDIDLE        CFG     0x40        [15:0] read idle time in cycles
0x018    ABO           CFG     0x00080010  [5:0] STOP_BOUND (16), [9:8] RFM_COUNT (0: 1,
                                           1: 2, 2: 4 RFMab, a write of 3 is stored as 2),
                                           [23:16] SETTLE (8)
0x01C    REF           CFG     0x440       [0] SAME_BANK, [6:4] POSTPONE (4), [10:8] PULLIN (4)
0x020    PRD_PERIOD    CFG     0x2AA       [15:0] periodic RFM period in cycles (682)
0x024    PRD_CFG       CFG     0x0520      [7:0] QUIET (32), [15:8] ACT_CAP (5)
0x028    PRD_ROT       SH      0x4         [3:0] ROT_LEN, periodic rotation length in RFM
                                           periods, 1 to 8 (0 is stored as 1, above 8 as 8),
                                           see 6.7
0x03C    ID            RO      0x485A0100  Block identifier and version
=======  ============  ======  ==========  ===============================================

``ENABLE`` starts scheduling. AXI requests are accepted while it is 0, but no request is issued
to DRAM. ``REF_EN`` starts refresh. Clearing it starts no new refresh and does not stop a refresh
job that has already started. A ``POSTPONE`` or ``PULLIN`` value above 4 reads back as written and
acts as 4.

6.3 Timing
----------

The timing registers are of type CFG at offset 0x040 + 4 x index. Values are in nCK unless marked
as cycles. Reset values are those of DDR5-5600 with 16 Gb x8 devices.

=====  =======  ===============  ======  =====================================================
Index  Offset   Name             Reset   Meaning
=====  =======  ===============  ======  =====================================================
0      0x040    T_RCD            45      ACT to column command
1      0x044    T_RP             45      PRE to ACT
2      0x048    T_RAS            90      ACT to PRE
3      0x04C    T_RC             135     ACT to ACT, same bank
4      0x050    T_CL             46      Read latency
5      0x054    T_CWL            44      Write latency
6      0x058    T_RRD_S          8       ACT to ACT, other bank group
7      0x05C    T_RRD_L          14      ACT to ACT, same bank group
8      0x060    T_FAW            38      Four-activate window
9      0x064    T_CCD_S          8       Column to column, other bank group
10     0x068    T_CCD_L          14      Read to read, same bank group
11     0x06C    T_CCD_L_WR       56      Write to write, same bank group
12     0x070    T_WR             84      Write recovery
13     0x074    T_RTP            21      Read to precharge
14     0x078    T_RTW            14      RD to WR, same rank
15     0x07C    T_WTR_S          7       Write to read, other bank group
16     0x080    T_WTR_L          28      Write to read, same bank group
17     0x084    T_RTRS           2       Rank switch data gap
18     0x088    T_RDRD_DR        10      RD to RD, other rank
19     0x08C    T_WRWR_DR        10      WR to WR, other rank
20     0x090    T_RDWR_DR        12      RD to WR, other rank
21     0x094    T_WRRD_DR        8       WR to RD, other rank
22     0x098    T_RFC1           826     REFab to any command of the rank
23     0x09C    T_RFCSB          364     REFsb to ACT in its bank set
24     0x0A0    T_RREFD          22      REFsb to REFsb, same rank
25     0x0A4    T_RFM            980     RFMab to any command of the rank
26     0x0A8    T_REFI           1365    Refresh interval in cycles
27     0x0AC    T_WRDATA         5       WR to ``o_dfi_wrdata_en`` in cycles
28     0x0B0    T_RDDATA_EN      5       RD to ``o_dfi_rddata_en`` in cycles
=====  =======  ===============  ======  =====================================================

Timing fields are 11 bits wide, T_REFI 16 bits and the two data latencies 4 bits. ``T_RFM`` is
546, 770 or 980 for the RFM service costs of 195, 275 and 350 ns.

The scheduler covers commands that are still in its pipeline with fixed masks, so some registers
have an upper limit. T_CCD_S and T_RRD_S must be at most 8. T_CCD_L, T_RRD_L, T_RTW and the four
cross-rank column rules must be at most 16. T_FAW must be at most 40. ``T_WRDATA`` must be at least
2 and ``T_RDDATA_EN`` at least 1. Every reset value meets these limits. ``T_RTRS`` is stored and
read back but used by no rule, so the four cross-rank column rules must include the rank switch
gap, and a ``T_RTRS`` larger than they allow is not met.

6.4 Domain registers
--------------------

Each domain ``d`` has a block of shadow registers at 0x200 + 0x20 x d. The values take effect at
the apply point (6.6). The read split uses a new ``RD_CAP`` from the second cycle after the copy,
because the read room of each domain is registered.

=======  ============  ======  ==========  ===============================================
Offset   Name          Type    Reset       Fields
=======  ============  ======  ==========  ===============================================
+0x00    DOM_CTRL      SH      0x0101      [0] ENABLE, [15:8] WEIGHT
+0x04    DOM_CAPS      SH      0x0810      [6:0] RD_CAP (16), [13:8] WR_CAP (8)
+0x08    DOM_BUDGET    SH      0x0         [7:0] activations per bank per interval, 0 = none
+0x0C    DOM_STARVE    SH      0x400       [15:0] starvation threshold in cycles, counted
                                           in ticks of 16 cycles (Scheduler, 7.1)
+0x10    DOM_PRD       SH      see text    [7:0] QUOTA (1), periodic ACTs per bank per RFM
                                           period, 0 is stored as 1, [18:16] PHASE
                                           (d modulo 4), see 6.7
=======  ============  ======  ==========  ===============================================

The reset value of DOM_PRD is 0x1 + 0x10000 x (d modulo 4), so domains 0, 4, 8 and 12 share
phase 0 with a quota of 1, and so on.

6.5 Counters
------------

Counters are 64 bits wide. Each has a low word at its offset and a high word four bytes above.
A read of the low word returns it and copies the high word into a snapshot, which a read of the
high word returns. A write to either word clears the counter. A read of a high word returns the
snapshot only when the last low-word read was of the same counter and the counter has not been
cleared since, and returns the live high word otherwise. Domain ``d`` has its counters at
0x400 + 0x40 x d, and the global counters are at 0x800. The following table lists the counters.

=======  ============  =================================================================
Offset   Name          Counts
=======  ============  =================================================================
+0x00    ACT           ACT commands charged to the domain
+0x08    ALERT         ABO episodes whose attribution window held the domain
+0x10    STALL         Episode stall cycles charged to the domain
+0x18    RFM           RFMab commands inside demand episodes charged to the domain
+0x20    BYTES         Bytes served, 64 per column command
0x800    PRD_RFM       RFMab commands outside demand episodes (global)
0x808    REF           REFab and REFsb commands (global)
0x810    EPISODE       ABO episodes, follow-on episodes and periodic holds included (global)
=======  ============  =================================================================

Every event is counted in one exact cycle. Cycles are numbered as on the ports: a command is in
cycle t when ``o_cmd0_valid`` or ``o_cmd1_valid`` shows it, and an episode starts in cycle s, which
is f + 3 for an ALERT_n first sampled low in cycle f while no episode is active. The episode
timeline, the window of ALERT and the charged domain of STALL and RFM are specified in Refresh,
RFM and ALERT Back-Off, sections 3.3, 4.1, 4.2 and 6.4. The following table gives the cycle in
which each event is counted.

=========  ====================================================  =================
Counter    Event                                                 Counted in cycle
=========  ====================================================  =================
ACT        ACT on slot 1 with ``trace_valid`` in cycle t         t
BYTES      RD, RDA, WR or WRA on slot 0 with ``trace_valid`` in  t
           cycle t
REF        REFab or REFsb on slot 1 in cycle t                   t
RFM        RFMab on slot 1 in cycle t inside a demand episode    t + 1
PRD_RFM    Any other RFMab on slot 1 in cycle t                  t + 1
EPISODE    Episode start in cycle s                              s
ALERT      Episode start in cycle s, each domain of the window   s + 1
STALL      Each cycle y in which activations are stopped         y + 1
=========  ====================================================  =================

A read returns the counter as it is in the setup phase of the access, or in the first access
cycle when the setup phase fell in reset. A low-word read whose setup phase is in cycle p returns
every event counted in cycles up to p - 1, and its snapshot holds the high word of the same
value. A clear whose access phase is in cycle a takes effect at the end of that cycle, so an event
counted in cycle a is lost and an event counted in cycle a + 1 is kept.

6.6 Apply point
---------------

Writing one to ``APPLY.APPLY`` copies every SH register to the live set at the next
refresh-interval boundary, which is counted every ``T_REFI`` cycles from the cycle in which
``ENABLE`` was set and cannot be moved by traffic. While ``ENABLE`` is 0 the copy happens in the
next cycle. A boundary in the cycle of the APPLY write does not count, and SH writes made while an
apply is pending are copied with it. ``APPLY`` reads as 1 until the copy. A sticky status bit whose
event comes in the cycle of its clear stays set.

6.7 Activation budgets and periodic quotas
------------------------------------------

An ACT is charged to the domain in its trace field. An ACT on the command slots in cycle t counts in
the refresh interval, or in the RFM period of its rank, that holds cycle t + 2. Counts are kept per
(domain, bank) pair and are exact, including ACTs in the last two cycles before a boundary, which
count in the new interval or period.

A pair whose count in the current interval reaches the domain's ``DOM_BUDGET`` (when it is not 0)
issues no further ACT until the next interval boundary, except for the entries of a long write
burst that is still streaming (3.4). A change of ``DOM_BUDGET`` takes effect at the interval
boundary where the apply happens (6.6), and an ACT that counts in the new interval is compared with
the new budget.

In periodic mode each rank has its own RFM periods on the grid counted from ENABLE (e is the first
cycle with ENABLE set, the cycle after the access phase of the CTRL write, and P is
``PRD_PERIOD``). The periods of rank 0 start in cycles e + k x P
(k = 1, 2, ...) and those of rank 1 in cycles e + floor(P / 2) + k x P (k = 0, 1, ...). A period
starts three cycles before the bus cycle of the rank's scheduled RFMab, and no traffic, late
command or mode change moves it. The period from e to the first start is period 0 of the rank, and
each start adds one. At each start the rank takes the live ``QUOTA`` and ``PHASE`` of every domain
and the live ``ROT_LEN`` L, and its phase number for the new period is the period number modulo L.
A domain may activate a bank of the rank only while the phase number equals its ``PHASE``, so a
domain whose ``PHASE`` is L or more never activates in periodic mode. A pair whose count in the
current period reaches the domain's ``QUOTA`` issues no further ACT to that bank until the rank's
next period starts. The quota that a domain sees therefore depends only on its own ACTs and on the
grid.

The hold of a pair at its budget or quota starts with the ACT that reaches the limit, at every
timing setting. From that ACT on, no ACT or PRE charged to the pair is issued to its bank until
the hold ends, apart from the entries of a streaming long write burst under a budget, so another
request of the pair never closes the row that the pair's last allowed ACT opened.

A change of ``QUOTA``, ``PHASE`` or ``ROT_LEN`` takes effect for each rank at its first period start
after the apply. When periodic mode takes effect, quota rules start for each rank at its first
period start after the apply point. When demand mode takes effect the quota holds end at once
and the phase holds one cycle later. The total cap
``ACT_CAP`` per bank and period stays in force in periodic mode as the DRAM safety bound, and bank
and bus timing still couple the domains. Pairs at their quota and domains out of phase do not set
``o_wr_domain_full``.

``STATUS.QUOTA_OVER`` is set when ``ACT_CAP`` is not 0 and, for some phase p below the live
``ROT_LEN``, the live ``QUOTA`` values of the enabled domains whose ``PHASE`` is p sum to more
than ``ACT_CAP``. The check runs in every cycle on the live values. The bit is set four cycles
after the copy to the live set (6.6), or four cycles after the ``PRD_CFG`` write, that makes the
setting exceed the cap, and it is set again in every cycle while the setting stays over the cap.

7 Reset
=======

While ``i_rst_n`` is low no port accepts a transfer (AWREADY, WREADY, ARREADY and PREADY are low)
and no command is issued. After reset the controller issues no command for a quiet time that covers
the longest DRAM operation that may have been in progress, then issues PREA to each rank and waits
tRP, because banks may have been open when reset arrived. AXI transfers are accepted from the
first cycle after reset, and APB transfers are taken as 6.1 gives. Refresh starts when ``REF_EN``
is set, and each rank is first given the refreshes that ``POSTPONE`` allows to be owed. An ALERT
that is low when reset ends is served after the quiet time and the PREA.
