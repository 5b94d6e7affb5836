=========================
Synthesis and timing
=========================

1 Flow
======

``make synth`` runs the OpenROAD flow's synthesis on the full-size design for ASAP7 with the slang
front end (``syn/config.mk``), keeps the unit hierarchy, and times the netlist at the slow corner
(``WC``) against the 2857 ps clock of ``syn/constraint.sdc`` with ``syn/timing.tcl``. The RAM
wrapper ``hz_ram_1r1w`` instantiates the platform's 1R1W register-file macros when
``HZ_ASAP7_MACROS`` is defined, and ``syn/macros/`` holds simulation models of those macros.
``NUM_CORES`` sets the threads of the synthesis run and defaults to every core.

The constraints give the clock an uncertainty of 50 ps for setup and hold. The following table
gives the port delays.

=============  =========  ==============================================================
Ports          Delay      Reference
=============  =========  ==============================================================
Inputs, max    600 ps     clock pin of one flip-flop of the unit under analysis
Inputs, min    50 ps      clock pin of one flip-flop of the unit under analysis
Outputs, max   600 ps     ideal clock edge
Outputs, min   50 ps      ideal clock edge
=============  =========  ==============================================================

In a unit layout every input is driven by a flip-flop of another unit on the same clock tree. An
input delay counted from the ideal edge leaves out that flip-flop's clock insertion delay, while
the unit's own flip-flops see the propagated clock, so hold repair would pad every input path by
the whole insertion delay. The minimum input delay is therefore given with ``-reference_pin`` on
the clock pin of the first positive-edge flip-flop of the unit, which adds the propagated latency
of that pin at each corner. A fixed value cannot do this, because the insertion delay measured
after clock tree synthesis ran from 77 ps (``hz_refresh`` at ``BC``) to 220 ps
(``hz_bank_timing`` at ``WC``), and is above 300 ps in the deeper tree of ``hz_axi_front``. The
reference pin may be up to the tree's skew (38 ps at ``WC`` in ``hz_bank_timing``) later than the
real driver, and the clock uncertainty is taken to cover that. Before clock tree synthesis the
clock is ideal and the reference adds nothing. OpenSTA keeps one reference pin per input port, so
the maximum input delay of 600 ps is counted from the same pin. Input setup paths of a unit layout
therefore also start after the launch insertion delay, which makes them stricter than with the
ideal edge by that delay (171 ps at ``WC`` in ``hz_bank_timing``), and matches a driver on the same
tree. No timing exception is set.

The timing of ``make synth`` is that of the mapped netlist before placement. Clocks are ideal,
wires carry no parasitics and the reset net has no buffer tree yet, so the figures are an early
check and not sign-off.

2 Full-size synthesis
=====================

``make synth`` of revision 89122d9, which holds the final RTL, gave 665,144 cells, of which 49,741
are flip-flops and 23 are register-file macros, and every unit meets the clock at the slow corner
before placement. The run took 66 minutes beside two layout runs and ``.ci/run``, with a peak of
2.6 GB in synthesis. The worst path of the whole design, ports included, has +321.7 ps of slack,
in the request queue entry's ``blocked_r``. The following table gives the registers and the worst
register slack of each unit, with the figures of revision 2d1f23f, which lacks only the read
response register of ``hz_axi_front_rd_split``, and of revision 5773884, the run before the last
change of the request queue entry.

==================  =========  ==========  ==========  ==========
Unit                Registers  89122d9     2d1f23f     5773884
==================  =========  ==========  ==========  ==========
``hz_axi_front``    9,818      +455.9      +455.9      +455.9
``hz_req_queue``    12,343     +321.7      +283.6      -157.9
``hz_bank_timing``  5,237      +1,111.3    +1,111.3    +1,150.0
``hz_sched``        4,246      +641.0      +560.2      +560.2
``hz_dfi_if``       1,173      +1,874.3    +1,874.3    +1,874.3
``hz_refresh``      1,043      +1,085.7    +1,085.7    +1,106.8
``hz_prac``         8,245      +1,559.4    +1,533.7    +1,530.9
``hz_csr``          7,659      +1,259.2    +1,259.2    +1,259.2
==================  =========  ==========  ==========  ==========

The scheduler, which failed by -110.8 ps in an earlier run, meets the clock with the registered
live domains of the write-cap turn debt and the held head of the Scheduler
specification, section 7. The failing path of ``hz_req_queue`` in revision 5773884 started at the free count
of the read free list, ran through the round-robin split pick of ``hz_axi_front`` into the
allocation select of the read entries (a net of fanout 128 with no buffer, 599 ps) and then
through the held and charge logic of the entry into ``charge_r`` (2,946 ps against 2,788 ps
required). The allocation select reached that logic through the next-state multiplexers of the
entry's own throttle, exemption and pending bits, although a live entry's view never depends on
it. The entry now forms that view from its registers alone, so the select drives only the last
multiplexer. The logic is the same, and the worst path of the unit is now the entries'
``blocked_r``.

3 Small build
=============

The build define ``HZ_REDUCED`` selects the small sizes of ``hz_pkg`` that the layout flow and the
formal proofs use. Every other parameter, the data widths and the timing registers keep their
full-size values. The following table gives the sizes that change.

======================  =========  ==========
Parameter               Full size  Small build
======================  =========  ==========
``NUM_DOMAINS``         16         8
``NUM_BG``              8          2
``BANKS_PER_BG``        4          2
``NUM_BANKS``           64         8
``RQ_DEPTH``            64         16
``WQ_DEPTH``            32         8
======================  =========  ==========

Eight domains is the smallest count at which the activation count RAM keeps its word of eight
counts, and 16 read and 8 write entries are the smallest depths that still hold the reset read
and write caps of a domain (16 and 8). Smaller values elaborate with width warnings and a wrong
reset configuration, so they are not used.

The small build packs the address fields at their widths, as the following table gives. Address
bits 33 to 31 are ignored, so addresses that differ only in them reach the same block. DECERR is
decided as in the full-size build. The domain is ``AxUSER[2:0]``, so domains 8 to 15 act as
domains 0 to 7.

===========  ========================================
Bits         Field
===========  ========================================
[5:0]        Byte within the 64-byte block
[6]          Bank group
[12:7]       Column burst index (column bits [9:4])
[13]         Bank
[14]         Rank
[30:15]      Row
[33:31]      Ignored
[39:34]      Must be zero (DECERR otherwise)
===========  ========================================

The register map is that of the full-size build, with every field at its bit position and width,
and each register reads back as written. The register decode of ``hz_csr`` keeps the low three
bits of the domain field of an address, so the domain registers and counters of domains 8 to 15
answer as those of domains 0 to 7 instead of with PSLVERR. The live value of a queue cap,
watermark or margin saturates at the largest value that the small build's field holds: 31 for
``RD_CAP`` and 15 for ``WR_CAP``, ``WQ_HIGH``, ``WQ_LOW`` and ``WR_FULL_MARGIN``. Because the queues
hold 16 and 8 entries, the saturated caps and watermarks act as their register values. A
``WR_CAP`` or ``WR_FULL_MARGIN`` above 15 can change the count at which ``o_wr_domain_full`` and
the write-cap trigger of the scheduler are set. The unit runs ``hz_axi_front_small`` and
``hz_csr_small`` of ``make test`` check the front end and the register file on the small build.

The small build of revision 89122d9 was synthesized with the commands of the first step of
``make pnr`` and timed with ``syn/timing.tcl``. Its ``hz_csr`` and ``hz_axi_front`` precede the
register fields and the rank bit described above. It has 153,022 cells, of which 17,135 are
flip-flops and 29 are register-file macros, and every unit meets the clock before placement at the
slow corner. The synthesis took 13 minutes. The following table gives the registers and the worst
register slack of each unit.

==================  =========  ==========
Unit                Registers  Slack (ps)
==================  =========  ==========
``hz_axi_front``    6,234      +921.4
``hz_refresh``      417        +1,039.0
``hz_req_queue``    2,309      +1,051.3
``hz_sched``        834        +1,235.1
``hz_csr``          4,116      +1,328.8
``hz_bank_timing``  1,137      +1,629.3
``hz_prac``         1,331      +1,734.2
``hz_dfi_if``       786        +1,897.8
==================  =========  ==========

The small build is still more than three times the 40,000 cells that one layout run can take
here, because the 512-bit read path of ``hz_axi_front``, the per-domain 64-bit counters of
``hz_csr`` and the per-domain AR slots do not depend on the queue depths or the bank count.
``make pnr`` therefore lays out the small build unit by unit.

4 Layout
========

``make pnr`` runs ``syn/run_pnr.sh``, which uses the stock OpenROAD flow with ``syn/config.mk``
and ``syn/constraint.sdc`` for every run. ``HZ_REDUCED=1`` selects the small build,
``HZ_UNIT`` names the top module of the run, ``PNR_UNITS`` selects the units and ``NUM_CORES``
the threads. The script does the following:

#. It synthesizes the whole small build and simulates the netlist (``syn/gate_sim.sh``).
   Icarus runs ``dv/gate/tb_gate_reset.sv`` with the PDK's own cell models, so every flip-flop
   starts at X, and fails if any control output (valid, ready and enable outputs, PSLVERR, the
   domain-full outputs, and RLAST under RVALID) is unknown in the 64 cycles after reset.
   Verilator then runs the top-level test ``single_rw`` on the same netlist. Verilator cannot run
   the UDP tables of the cell library, so the flip-flops come from the PDK's ``dff.v`` and from
   ``dv/gate/asap7_dff.v``.
#. It places the whole small build, builds its clock tree, and times the result at both corners
   with placement parasitics (``syn/place_timing.tcl``). ``scripts/check_pnr.py --placed``
   fails on negative setup or hold slack. This run gives the clock of paths that cross unit
   boundaries, such as the read allocation path from the free count of ``hz_req_queue``
   through the split pick of ``hz_axi_front`` back into the read entries, and hold between
   units on one clock tree. ``PNR_WHOLE=0`` skips the first two steps and this one.
#. It runs the flow to the final layout for each unit, writes ``signoff.rpt`` with
   ``syn/signoff.tcl`` and checks it with ``scripts/check_pnr.py``. Each unit takes every port
   at 600 ps of input and output delay, which does not add up on a path through several units,
   so the unit layouts show routing, router DRC and the timing inside each unit, and the clock of
   the whole build is the result of the placement step.

The check fails when a report or one of its sections is missing, and unless every signal net with
two or more pins carries a wire, the last iteration of the detailed router ends with no DRC
violation, and the setup and hold slack at 350 MHz are non-negative at the slow (``WC``) and fast
(``BC``) corners, with the extracted parasitics of ``6_final.spef``.

Hold is repaired with 5 ps to spare (``HOLD_SLACK_MARGIN``), because repair to zero once left the
fast corner a fraction of a picosecond short. ``hz_sched`` uses larger clock sink clusters, which
shorten its tree. ``hz_dfi_if`` has 3,651 pins, which do not fit the perimeter of the die that the
default utilization of 40 percent gives (1,708 pin positions), so it is laid out at 8 percent
with the clock sink clusters of ``hz_sched``. ``hz_axi_front`` may use the platform's hold buffer
``HB4xp67``, keeps its port buffers at ``BUFx2`` and leaves the overflows of global routing to the
detailed router (section 4.2).

4.1 Clock insertion delay
-------------------------

The following table gives the clock latency of the flip-flops after clock tree synthesis, read
with ``report_clock_latency`` from the placed database with estimated parasitics. It is the source
of the figures in section 1. The range of ``hz_axi_front`` includes its macro clock pins
(section 4.2).

==================  ========  ==========  ==============  ==============
Unit                Revision  Tree depth  WC (ps)         BC (ps)
==================  ========  ==========  ==============  ==============
``hz_refresh``      35e51b5   3 buffers   144.1 to 165.5  77.3 to 92.4
``hz_bank_timing``  586b792   4 buffers   182.2 to 220.4  113.5 to 144.9
``hz_axi_front``    87e1c12   5 buffers   319.8 to 600.5  229.7 to 463.0
``hz_axi_front``    12128a1   4 to 6      371.6 to 435.0  249.0 to 305.9
==================  ========  ==========  ==============  ==============

The row of revision 12128a1 was read from the clock arrival at every flip-flop and macro clock pin
of the database after clock tree synthesis, with estimated parasitics. Its macro clock pins are four
buffers deep, a delay buffer of the tool included, and its flip-flops five or six.

Revision 35e51b5 counted the minimum input delay of 50 ps from the ideal edge, and revision
586b792 added a fixed 70 ps of launch insertion delay, below the least latency at ``BC`` above.
Neither was enough. The following table gives the hold repair of clock tree synthesis with those
constraints and with the reference pin of revisions 87e1c12 and f345e27 and of the final RTL.

==================  ========  =========  ===========  ==============  ============  ==============
Unit                Revision  Endpoints  Worst (ps)   Buffers         Final (ps)    Result
==================  ========  =========  ===========  ==============  ============  ==============
``hz_refresh``      35e51b5   354        -137.2       696             +5.2          repaired
``hz_bank_timing``  586b792   291        -119.6       1,079           +5.0          repaired
``hz_dfi_if``       586b792   771        -123.2       1,790           -63.8         buffer limit
``hz_axi_front``    f2a2e19   6,705      -384.0       5,073           -266.0        stopped
``hz_dfi_if``       87e1c12   710        -26.4        813             +5.0          repaired
``hz_axi_front``    87e1c12   5,284      -249.9       8,965           -170.3        buffer limit
``hz_refresh``      f345e27   38         -4.7         38              +5.0          repaired
``hz_axi_front``    5f3e8dc   5,123      -74.2        8,637           -31.9         buffer limit
``hz_axi_front``    12128a1   5,169      -91.1        6,302           +5.0          repaired
==================  ========  =========  ===========  ==============  ============  ==============

The last run of ``hz_axi_front`` repaired hold with the platform's hold buffer ``HB4xp67`` and the
one before it with ``BUFx2`` (section 4.2).

Almost every failing endpoint of the fixed-delay runs was a flip-flop or macro pin fed straight
from an input port. In ``hz_axi_front`` the worst of them were the write data registers of both
data buffers (``beat_data_r`` and ``ram_wr_data_r``) and the read address pins of the write data
buffer macros. A register slack of about -305 ps against a 120 ps input delay puts that unit's
insertion delay above 300 ps at ``WC``. The run was stopped after 1,220 repair iterations,
because with 6,705 failing endpoints it could not have finished in the time available. The
placed database of ``hz_bank_timing`` was timed again with the reference pin, which gave input
hold slack of +129.9 ps at ``WC`` and +59.0 ps at ``BC`` after the repair above, so most of its
1,079 hold buffers only made up for the fixed delay.

4.2 Hold at the data buffer macros
----------------------------------

An earlier layout of ``hz_axi_front`` stopped in hold repair at -354 ps on the write data pins of
the read data buffer macros, which are driven straight from the unit's input ports. The
register-file macros require 50 ps of hold on their write data, address and enable pins at both
corners (the ``fakeregfile`` Liberty files), so the macros' own requirement accounts for only
50 ps of it. In that run the input delay counted from the ideal edge while the macro clock came
after the whole insertion delay of the unit.

To separate the two causes, revision f2a2e19 wrote the read data buffer from a register beside
its macros, as the write data buffer already is. The entry still turned present in the cycle of
the DFI write, so the read latency was unchanged, and that revision passed the ``hz_axi_front``
unit test (16 of 16 runs, ``make BUILD=build/layout COVERAGE=0 JOBS=2 unit-hz_axi_front``) and
the 40 runs of the top-level list ``tests_core.list`` with ``COVERAGE=0``. The layout of revision
87e1c12, which has both that register and the reference pin of section 1, showed that neither
cause is the main one. The worst hold path before repair ran from the new register to a macro's
write data pin. The following table gives that path at ``BC``, where it was -249.9 ps.

=========================================  ==========
Point                                      Time (ps)
=========================================  ==========
Register clock pin (five buffers)          259.7
Data at the macro pin                      312.4
Macro clock pin (three buffers)            462.4
Required, with 50 ps uncertainty and hold  562.4
=========================================  ==========

The clock tree synthesis of the flow builds one tree for the 50 macro clock pins and another for the
6,725 flip-flops, and the leaf buffer of the macro tree that drives this macro takes 285.7 ps alone.
The clock latencies of the unit span 320 to 600 ps at ``WC`` and 230 to 463 ps at ``BC``, with macro
clock pins at both ends, and this macro sees the clock 203 ps after the register at ``BC``. Paths
from flip-flops into the macros therefore fail hold whether or not a register stands in front of
them, so the register was removed again and the final RTL is that of the earlier revisions. Two
clock tree settings for the macro sinks, clusters of one macro pin and clusters of two with balanced
levels (``CTS_ARGS`` on the command line, from the placement of revision 87e1c12), made the worst
slack before repair -308.9 ps and were not kept.

The layout of the final RTL (revision 5f3e8dc) showed that the macros' own hold requirement is now
the larger cause. The ``fakeregfile`` Liberty files give no clock tree path delay for ``wclk`` and
``rclk``, so clock tree synthesis treats the macro clock pins as sinks without insertion delay,
builds them a tree of their own and balances it against the flip-flops. In that placement the macro
clock pins saw the clock from 233.6 to 294.7 ps at ``BC`` and the flip-flops from 252.5 to
295.7 ps, so the macro tree was no longer late as a whole. Single macros still saw the clock up to
49 ps after the flip-flop that the input delay refers to.

Even without skew, the 50 ps hold of a macro input and the 50 ps clock uncertainty put the required
time 100 ps after the clock edge. The write data of the write data buffer comes from flip-flops with
a clock-to-output of 51.3 ps at ``BC``, and that of the read data buffer from input ports with 50 ps
of minimum input delay and a port buffer of about 21 ps. These pins therefore need about 45 ps and
25 ps of added delay before any skew is counted. The 25 macros have 2,600 input pins besides their
clocks, and 1,103 of them failed hold at ``BC`` before repair. With the default tree, hold repair
inserted 8,637 ``BUFx2`` buffers of about 16 ps each and stopped at its buffer limit (RSZ-0060) with
-31.9 ps left (section 4.1).

The following table gives the clock tree settings that were tried on that placement. Each was run
as clock tree synthesis alone on the placed database of revision 5f3e8dc, with the options added to
those of the flow, and timed at ``BC`` with estimated parasitics before hold repair. The failing
endpoints are those of the whole unit.

==============================================================  ==============  ==============  ==========  =========
Options                                                         Macro clock     Flip-flop       Worst hold  Failing
                                                                pins (ps)       clock (ps)      (ps)        endpoints
==============================================================  ==============  ==============  ==========  =========
none (the flow's own)                                           233.6 to 294.7  252.5 to 295.7  -74.2       1,607
``-no_insertion_delay``                                         232.9 to 351.0  225.3 to 304.5  -143.4      1,575
``-macro_clustering_size 2 -macro_clustering_max_diameter 20``  231.1 to 347.5  252.7 to 295.9  -126.0      1,627
``-macro_clustering_max_diameter 20``                           250.2 to 301.2  245.7 to 288.9  -93.7       1,599
``-sink_clustering_size 10 -sink_clustering_max_diameter 25``   249.2 to 310.3  260.4 to 295.8  -81.3       1,240
==============================================================  ==============  ==============  ==========  =========

One tree for all sinks put up to eight macro clock pins of 25 fF each on one leaf buffer, with a
slew of 327 ps. A cluster per macro left the upper levels of the macro tree with long unbuffered
wires. Smaller flip-flop clusters made the flip-flop tree later, but the tool then inserted a delay
buffer of about 90 ps in front of the macro tree to balance the two, and
``-delay_buffer_derate 0`` gave the same tree and the same figures. No setting brought the macro
clock pins the 25 to 45 ps ahead of the flip-flops that their inputs need, so the flow's own tree
is kept.

The fix is in hold repair. ``HB4xp67``, the platform's hold buffer, gives about 38 ps at ``BC`` for
1.4 times the area of ``BUFx2``, and hold repair chooses its buffer by delay per area. The platform
keeps it on the dont-use list with the other cells of fractional drive, so ``syn/config.mk`` takes
it off that list for ``hz_axi_front`` alone. On the clock tree of the first row above, hold repair
then inserted 6,125 buffers and left every endpoint with +5.0 ps or more before the final
legalization, and +2.0 ps after it. With the cell allowed, the flow also used it for all 2,612 port
buffers. On the worst path from an input port to an output port the two port buffers then took
204 ps at ``WC``, and its setup slack was -10.9 ps after clock tree synthesis in revision c23b4fe.
``syn/config.mk`` therefore keeps the port buffers at ``BUFx2`` for this unit.

The hold buffers sit beside the read data buffer macros on the write data nets from the input
ports, and global routing of revision 12128a1 ended its 30 congestion iterations with 91 overflows
there, which stops the flow. ``syn/config.mk`` therefore lets global routing finish with them
(``-allow_congestion``) for this unit, and the detailed router must clear them, as the router DRC
count of the check in section 4 requires.

4.3 Layout results
------------------

The layout runs were made unit by unit on the small build with two or three threads each, with the
flow commands of ``syn/run_pnr.sh`` (the layout step of ``make pnr`` with ``PNR_UNITS`` set to the
unit) on a copy of the named revision. Four or five runs shared the machine's eight cores and 23 GB,
beside other work, at a load average of 10 to 19.

Seven units passed every check of ``scripts/check_pnr.py``. The synthesizable RTL of each of them
and of the packages it uses is the same in the named revision as in the final RTL, because the
later changes of those files are in their assertion blocks only. The following table gives their
figures, with the cells counted after synthesis and the run time of the flow steps from synthesis
to the final report.

=================================  ================  ================  ================
Check                              ``hz_refresh``    ``hz_prac``       ``hz_sched``
=================================  ================  ================  ================
Revision                           5f3e8dc           5f3e8dc           5f3e8dc
Cells after synthesis              4,722             11,911            15,820
Hold buffers of clock tree step    51                492               145
Signal nets routed                 4,869 of 4,869    12,697 of 12,697  16,733 of 16,733
Router DRC violations              0                 0                 0
Setup slack, slow corner (WC)      +270.0 ps         +1,080.2 ps       +534.2 ps
Hold slack, slow corner (WC)       +13.4 ps          +13.4 ps          +27.5 ps
Setup slack, fast corner (BC)      +1,325.3 ps       +1,339.5 ps       +1,445.2 ps
Hold slack, fast corner (BC)       +4.1 ps           +0.7 ps           +1.5 ps
Run time                           19 min            98 min            91 min
=================================  ================  ================  ================

=================================  ================  ================
Check                              ``hz_req_queue``  ``hz_csr``
=================================  ================  ================
Revision                           5f3e8dc           5f3e8dc
Cells after synthesis              30,477            28,466
Hold buffers of clock tree step    96                711
Signal nets routed                 30,947 of 30,947  28,540 of 28,540
Router DRC violations              0                 0
Setup slack, slow corner (WC)      +1,008.4 ps       +855.2 ps
Hold slack, slow corner (WC)       +41.0 ps          +44.1 ps
Setup slack, fast corner (BC)      +1,374.3 ps       +1,400.7 ps
Hold slack, fast corner (BC)       +3.8 ps           +4.3 ps
Run time                           87 min            95 min
=================================  ================  ================

=================================  ================  ================
Check                              ``hz_dfi_if``     ``hz_bank_timing``
=================================  ================  ================
Revision                           87e1c12           586b792
Cells after synthesis              5,012             17,047
Hold buffers of clock tree step    813               1,079
Signal nets routed                 10,530 of 10,530  17,792 of 17,792
Router DRC violations              0                 0
Setup slack, slow corner (WC)      +1,155.0 ps       +1,001.7 ps
Hold slack, slow corner (WC)       +19.0 ps          +38.7 ps
Setup slack, fast corner (BC)      +1,362.3 ps       +1,680.7 ps
Hold slack, fast corner (BC)       +0.3 ps           +6.1 ps
Run time                           61 min            127 min
=================================  ================  ================

``hz_bank_timing`` was laid out with the fixed-delay constraint of revision 586b792. Its final
layout was therefore timed again with ``syn/signoff.tcl`` after reading the final
``syn/constraint.sdc``, and ``scripts/check_pnr.py`` passed on that report too: setup +830.3 ps
and hold +65.6 ps at ``WC``, setup +1,583.0 ps and hold +6.1 ps at ``BC``. Its run time does not
count a first detailed routing that was killed by signal 9 after 26 minutes, when the machine's
memory was exhausted. The run times of ``hz_req_queue`` and ``hz_csr`` do not count a first
detailed routing of each that was killed in the same way, after 66 and 99 minutes. Their second
detailed routing ran from the global routing of the first run, after other runs had ended, and
took 46 and 41 minutes at a peak of 9.9 and 9.6 GB. The following table gives the
state of the other unit.

==================  ========  ======  =================================================
Unit                Revision  Cells   Result
==================  ========  ======  =================================================
``hz_axi_front``    dc2fd5f   39,476  hold repaired in clock tree synthesis, stopped
                                      in global routing (below)
==================  ========  ======  =================================================

The layout of ``hz_axi_front`` ran with two threads beside four other layout runs, at a load average
of 13 to 19. It was started from synthesis at revision 12128a1 and resumed at global routing with
revision dc2fd5f, whose setting for that step is the only difference between the two (section 4.2).
Synthesis gave 39,476 cells, of which 6,208 are flip-flops and 25 are register-file macros. Clock
tree synthesis took 4 minutes and ended with hold repaired at both corners (section 4.1) and no
setup violation. Global routing then took 11 minutes for pin access and 11 minutes for its first
pass, which ended with the 91 overflows of section 4.2. The incremental routing after the repair of
the global routing step had run for 33 minutes without an end when the run was stopped, so detailed
routing was not reached. This layout therefore has no router DRC count and no sign-off report, and
``scripts/check_pnr.py`` was not run on it. The layout of ``hz_axi_front`` remains open. Its
RTL is that of revision 5f3e8dc, one register short of the final RTL, which registers the domain
enable of an accepted AR for its read response.

4.4 Netlist simulation
----------------------

Both checks of ``syn/gate_sim.sh`` passed on the small-build netlist of revision 89122d9, which
holds the final RTL. Every control output was known in all 64 cycles after reset from X in
Icarus, and ``single_rw`` passed in Verilator on the same netlist. The checks ran as the first
step of ``make pnr``, run with the same commands on a copy of that revision.
