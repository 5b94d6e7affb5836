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

``make synth`` of revision 4e4651a, the final RTL, gave 760,631 cells, of which 50,155 are
flip-flops and 23 are register-file macros, and every unit meets the clock at the slow corner
before placement. Synthesis took 57 minutes beside three layout runs. The worst path of the whole
design, ports included, has +454.4 ps of slack and ends at ``o_wr_domain_full`` of
``hz_axi_front``. The following table gives the registers and the worst register slack of each
unit, beside the figures of revision 0358537, which lacks the activation lag (Scheduler, section
3.1). Only ``hz_prac``, ``hz_sched`` and the top's wiring between them differ in RTL between the
two, and the other units differ only by the run of the synthesis tool. The 65 new registers of ``hz_prac`` hold the lag.

==================  =========  ==========  ==========
Unit                Registers  4e4651a     0358537
==================  =========  ==========  ==========
``hz_axi_front``    9,821      +454.4      +454.4
``hz_req_queue``    12,343     +512.1      +512.1
``hz_bank_timing``  5,237      +1,168.5    +1,210.7
``hz_sched``        4,572      +529.6      +529.6
``hz_dfi_if``       1,173      +1,874.3    +1,874.3
``hz_refresh``      1,063      +973.9      +973.9
``hz_prac``         8,310      +1,557.5    +1,472.3
``hz_csr``          7,659      +1,257.0    +1,257.0
==================  =========  ==========  ==========

The read allocation path runs from the free count of the read free list through the round-robin
split pick of ``hz_axi_front`` into the allocation select of the read entries, a net of fanout 128
with no buffer. Each entry forms its own view of its throttle, exemption and pending bits from its
registers alone, so the select drives only the last multiplexer before the entry's registers.
The pair order of the scheduler adds a comparison of every read entry with every write entry of
the same domain and bank to stage 1, and with it and the direction rules ``hz_sched`` keeps
+529.6 ps.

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

The small build of revision 4e4651a, synthesized by the first step of ``make pnr``, has 160,501
cells, of which 17,250 are flip-flops and 29 are register-file macros. Its timing is that of the
placed whole build in section 4.3, which includes the paths between units.

The small build is still more than three times the 40,000 cells that one layout run can take
here, because the 512-bit read path of ``hz_axi_front``, the per-domain 64-bit counters of
``hz_csr`` and the per-domain AR slots do not depend on the queue depths or the bank count.
``make pnr`` therefore lays out the small build unit by unit, and places the whole build
without routing it.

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
fast corner a fraction of a picosecond short. ``hz_prac`` repairs with 15 ps to spare, because with
5 ps its routed layout ended 3.6 ps short at ``BC`` on the write address and data pins of the
count RAM macros, which need the macros' 50 ps of hold. ``hz_sched`` uses larger clock sink
clusters, which shorten its tree. ``hz_dfi_if`` has 3,651 pins, which do not fit the perimeter of the die that the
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

The runs were made with the flow commands of ``syn/run_pnr.sh`` on a copy of the named revision,
with two or three threads each, up to five runs at a time beside ``.ci/run`` on the machine's
eight cores and 23 GB.

The placement step on the whole small build of revision 4e4651a, the final RTL, passed
``scripts/check_pnr.py --placed``. The following table gives its figures, with placement
parasitics and the propagated clock after clock tree synthesis.

=================================  ==================
Check                              Whole small build
=================================  ==================
Revision                           4e4651a
Cells after synthesis              160,501
Hold buffers of clock tree step    8,562
Setup slack, slow corner (WC)      +6.9 ps
Hold slack, slow corner (WC)       +22.5 ps
Setup slack, fast corner (BC)      +724.3 ps
Hold slack, fast corner (BC)       +2.5 ps
=================================  ==================

The worst setup path runs from the input port ``i_axi_awlen`` through the AW admission logic of
``hz_axi_front`` to the output port ``o_axi_awready``, within the 600 ps port budgets of the top.
The worst hold paths end at the read data registers of ``hz_dfi_if`` ahead of the read data
buffer. This step stops
after clock tree synthesis, so its wires are estimates from placement and it has no routing check.

The following table gives the unit layouts on the final RTL that passed every check of
``scripts/check_pnr.py``, with the cells counted after synthesis.

=================================  ================  ================  ================  ================
Check                              ``hz_refresh``    ``hz_prac``       ``hz_sched``      ``hz_csr``
=================================  ================  ================  ================  ================
Revision                           8c69ccd           4e4651a           401674b           60230b6
Cells after synthesis              4,779             11,967            17,950            28,289
Hold buffers of clock tree step    52                1,112             40                907
Signal nets routed                 4,918 of 4,918    13,384 of 13,384  18,659 of 18,659  28,387 of 28,387
Router DRC violations              0                 0                 0                 0
Setup slack, slow corner (WC)      +359.0 ps         +1,045.6 ps       +277.8 ps         +696.2 ps
Hold slack, slow corner (WC)       +27.5 ps          +24.6 ps          +26.7 ps          +26.5 ps
Setup slack, fast corner (BC)      +1,351.5 ps       +1,308.3 ps       +1,309.8 ps       +1,363.3 ps
Hold slack, fast corner (BC)       +4.1 ps           +10.5 ps          +2.6 ps           +5.5 ps
=================================  ================  ================  ================  ================

The RTL of ``hz_refresh`` and ``hz_req_queue`` is the same in revision 8c69ccd as in the final
RTL, that of ``hz_csr`` and of the packages it uses is the same in revision 60230b6, and that of
``hz_sched`` and its packages is the same in revision 401674b. ``hz_prac`` was laid out on the
final RTL. Neither of the two new layouts is an ECO, and no ECO or metal-change script exists. ``hz_dfi_if`` and ``hz_bank_timing``, whose RTL has not changed since, keep their layouts of
revisions 87e1c12 and 586b792, which passed the same checks. ``hz_bank_timing`` was laid out with
an earlier input delay constraint and was timed again with ``syn/signoff.tcl`` after reading the
current ``syn/constraint.sdc``.

=================================  ================  ================
Check                              ``hz_dfi_if``     ``hz_bank_timing``
=================================  ================  ================
Revision                           87e1c12           586b792
Cells after synthesis              5,012             17,047
Hold buffers of clock tree step    813               1,079
Signal nets routed                 10,530 of 10,530  17,792 of 17,792
Router DRC violations              0                 0
Setup slack, slow corner (WC)      +1,155.0 ps       +830.3 ps
Hold slack, slow corner (WC)       +19.0 ps          +65.6 ps
Setup slack, fast corner (BC)      +1,362.3 ps       +1,583.0 ps
Hold slack, fast corner (BC)       +0.3 ps           +6.1 ps
=================================  ================  ================

``hz_req_queue`` of revision 8c69ccd also passed every check: 35,461 cells after synthesis, 92 hold
buffers, 35,875 of 35,875 signal nets routed, no router DRC violation, setup +907.8 ps and hold
+55.7 ps at ``WC``, setup +1,363.7 ps and hold +4.0 ps at ``BC``. Its first detailed routing was
killed by the kernel's out-of-memory handler at 8.4 GB beside three other layout runs, and the
second ran from the global routing of the first.

``hz_axi_front`` was not laid out on the final RTL. The last run, on revision dc2fd5f, repaired
hold in clock tree synthesis and stopped in global routing (section 4.2).

4.4 Netlist simulation
----------------------

Both checks of ``syn/gate_sim.sh`` passed on the small-build netlist of revision 4e4651a, the
final RTL. Every control output was known in all 64 cycles after reset from X in
Icarus, and ``single_rw`` passed in Verilator on the same netlist. The checks ran as the first
step of ``make pnr``, run with the same commands on a copy of that revision.
