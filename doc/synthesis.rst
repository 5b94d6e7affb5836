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

``make synth`` of revision eb2b72f, the final RTL, gave 761,741 cells, of which 51,269 are
flip-flops and 23 are register-file macros, and every unit meets the clock at the slow corner
before placement. Synthesis took 52 minutes on two threads beside two layout runs. The worst path
of the whole design, ports included, has +414.5 ps of slack and runs from ``i_axi_awlen`` to the
``o_wr_domain_full`` register of ``hz_axi_front``. The following table gives the registers and
the worst register slack of each unit, beside the figures of revision 4e4651a. Between the two,
the data buffers of ``hz_axi_front`` gained 1,114 falling-edge flip-flops on their inputs and its
AW decision was restructured (section 4.2), and ``hz_refresh`` holds a scheduled REF while the
other rank is in a refresh (Refresh, RFM and ALERT Back-Off, section 6.1). The other units differ
only by the run of the synthesis tool.

==================  =========  ==========  ==========
Unit                Registers  eb2b72f     4e4651a
==================  =========  ==========  ==========
``hz_axi_front``    10,935     +414.5      +454.4
``hz_req_queue``    12,343     +512.5      +512.1
``hz_bank_timing``  5,237      +1,169.2    +1,168.5
``hz_sched``        4,572      +529.6      +529.6
``hz_dfi_if``       1,173      +1,874.3    +1,874.3
``hz_refresh``      1,063      +1,088.4    +973.9
``hz_prac``         8,310      +1,490.3    +1,557.5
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

The small build of revision eb2b72f, synthesized by the first step of ``make pnr``, has 162,156
cells, of which 17,250 are flip-flops on the rising edge, 1,106 are the falling-edge flip-flops of
the data buffer inputs (section 4.2) and 29 are register-file macros. Its timing is that of the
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
``HZ_UNIT`` names the top module of the run, ``PNR_UNITS`` selects the units, ``PNR_JOBS`` the
number of flows that run at once (one by default) and ``NUM_CORES`` the threads of each flow
(every core divided by ``PNR_JOBS`` by default). One flow at a time is the default because the
detailed routing of ``hz_axi_front`` took 15.2 GB on three threads and that of
``hz_req_queue`` about 10 GB, and two such flows do not fit in 24 GB. The script does the
following:

#. It synthesizes the whole small build and simulates the netlist (``syn/gate_sim.sh``).
   Icarus runs ``dv/gate/tb_gate_reset.sv`` with the PDK's own cell models, so every flip-flop
   starts at X, and fails if any control output (valid, ready and enable outputs, PSLVERR, the
   domain-full outputs, and RLAST under RVALID) is unknown in the 64 cycles after reset.
   Verilator then runs the top-level test ``single_rw`` on the same netlist. Verilator cannot run
   the UDP tables of the cell library, so the flip-flops come from the PDK's ``dff.v`` and from
   ``dv/gate/asap7_dff.v``, which also models the falling-edge flip-flops of section 4.2.
#. It places the whole small build, builds its clock tree, and times the result at both corners
   with placement parasitics (``syn/place_timing.tcl``). ``scripts/check_pnr.py --placed``
   fails on negative setup or hold slack. This run gives the clock of paths that cross unit
   boundaries, such as the read allocation path from the free count of ``hz_req_queue``
   through the split pick of ``hz_axi_front`` back into the read entries, and hold between
   units on one clock tree. ``PNR_WHOLE=0`` skips the first two steps and this one.
#. It runs the flow to the final layout for each of the eight units, writes ``signoff.rpt``
   with ``syn/signoff.tcl`` and checks it with ``scripts/check_pnr.py``. Each unit takes every
   port at 600 ps of input and output delay, which does not add up on a path through several
   units, so the unit layouts show routing, router DRC and the timing inside each unit, and the
   clock of the whole build is the result of the placement step.

Each flow prints its checks when it ends, and ``make pnr`` fails if any flow stopped or any check
failed. A check fails when a report or one of its sections is missing, and unless every signal
net with two or more pins carries a wire, the last iteration of the detailed router ends with no
DRC violation, and the setup and hold slack at 350 MHz are non-negative at the slow (``WC``) and
fast (``BC``) corners, with the extracted parasitics of ``6_final.spef``.

Hold is repaired with 5 ps to spare (``HOLD_SLACK_MARGIN``), because repair to zero once left the
fast corner a fraction of a picosecond short. ``hz_prac`` repairs with 15 ps to spare, because with
5 ps its routed layout ended 3.6 ps short at ``BC`` on the write address and data pins of the
count RAM macros, which need the macros' 50 ps of hold. ``hz_sched`` uses larger clock sink
clusters, which shorten its tree. ``hz_dfi_if`` has 3,651 pins, which do not fit the perimeter of
the die that the default utilization of 40 percent gives (1,708 pin positions), so it is laid out
at 8 percent with the clock sink clusters of ``hz_sched``. ``hz_axi_front`` places its macros with
a 5 um halo at the sides, may use the platform's hold buffer ``HB4xp67`` and keeps its port
buffers at ``BUFx2`` (section 4.2).

4.1 Clock insertion delay
-------------------------

The following table gives the clock latency of the flip-flops after clock tree synthesis, read
with ``report_clock_latency`` from the placed database with estimated parasitics. It is the source
of the figures in section 1. The range of ``hz_axi_front`` includes its macro clock pins, which
are at both ends of it, and only its ``WC`` range was read.

==================  ========  ==========  ==============  ==============
Unit                Revision  Tree depth  WC (ps)         BC (ps)
==================  ========  ==========  ==============  ==============
``hz_refresh``      35e51b5   3 buffers   144.1 to 165.5  77.3 to 92.4
``hz_bank_timing``  586b792   4 buffers   182.2 to 220.4  113.5 to 144.9
``hz_axi_front``    2e90fb2   not read    248.7 to 476.4  not read
==================  ========  ==========  ==============  ==============

Revision 35e51b5 counted the minimum input delay of 50 ps from the ideal edge, and revision
586b792 added a fixed 70 ps of launch insertion delay, below the least latency at ``BC`` above.
Neither was enough. The following table gives the hold repair of clock tree synthesis with those
constraints and with the reference pin of revision 87e1c12 and later.

==================  ========  =========  ===========  ==============  ============  ==============
Unit                Revision  Endpoints  Worst (ps)   Buffers         Final (ps)    Result
==================  ========  =========  ===========  ==============  ============  ==============
``hz_refresh``      35e51b5   354        -137.2       696             +5.2          repaired
``hz_bank_timing``  586b792   291        -119.6       1,079           +5.0          repaired
``hz_dfi_if``       586b792   771        -123.2       1,790           -63.8         buffer limit
``hz_dfi_if``       87e1c12   710        -26.4        813             +5.0          repaired
``hz_refresh``      f345e27   38         -4.7         38              +5.0          repaired
``hz_axi_front``    2e90fb2   3,946      -19.3        4,130           +5.0          repaired
==================  ========  =========  ===========  ==============  ============  ==============

Almost every failing endpoint of the fixed-delay runs was a flip-flop fed straight from an input
port. The placed database of ``hz_bank_timing`` was timed again with the reference pin, which gave
input hold slack of +129.9 ps at ``WC`` and +59.0 ps at ``BC`` after the repair above, so most of
its 1,079 hold buffers only made up for the fixed delay.

4.2 Data buffer macros
----------------------

The read and write data buffers of ``hz_axi_front`` are ``hz_ram_1r1w`` instances of 512 and 576
bits, which the small build tiles over 12 and 13 register-file macros ``fakeregfile_32x46``. Each
macro is 6.08 by 16.8 um and has all 152 of its signal pins on one edge. The ``fakeregfile``
Liberty files require 50 ps of hold on the write and read inputs at both corners.

With the 50 ps clock uncertainty the required time at a macro input is 100 ps after the clock
edge, which is more than the clock-to-output of a flip-flop (51.3 ps at ``BC``) or the minimum
input delay of 50 ps. Driven from the rising edge, each of the 2,600 macro input pins would need
25 to 45 ps of added delay before any clock skew is counted. Both data buffers therefore set
``FALL_INPUTS``, which holds the write enable, address and data and the read enable and address
in flip-flops clocked on the falling edge. The macros sample them at the next rising edge, so the
latency is that of direct inputs, and the macros' hold is met by half a clock period without
delay buffers. The paths into the falling-edge flip-flops have half a period for setup. They start
at registers of the unit and at the inputs from ``hz_dfi_if`` (the read data and the read select
of the write data buffer), which take 600 ps of input delay in the unit layout.

The macro placer sets the macros in rows, side by side, and turns them so that the pin edges of
neighbours often face each other. With a halo of 2 um the channel between two facing pin edges is
4 um wide and carries the nets of 304 pins. Global routing of revision 2e90fb2 ended its 30
congestion iterations with 29 overflows in these channels and stopped after the repair of the
routed design. ``syn/config.mk`` gives ``hz_axi_front`` a halo of 5 um at the sides, which leaves
channels of 10 um, and global routing then ended with no overflow. The following table gives the
hold repair of clock tree synthesis in that layout, at ``BC`` with estimated parasitics.

=====================================  ==================================
Figure                                 ``hz_axi_front``, revision 2e90fb2
=====================================  ==================================
Endpoints failing hold before repair   3,946
Worst hold slack before repair         -19.3 ps (``u_wr/beat_data_r``)
Hold buffers inserted                  4,130
Worst hold slack after repair          +5.0 ps
=====================================  ==================================

The failing endpoints are registers of the unit. ``HB4xp67``, the platform's hold buffer, gives
about 38 ps at ``BC`` for 1.4 times the area of ``BUFx2``, and hold repair chooses its buffer by
delay per area. The platform keeps it on the dont-use list with the other cells of fractional
drive, so ``syn/config.mk`` takes it off that list for ``hz_axi_front`` and the whole small build.
With the cell allowed, the flow also used it for all 2,612 port buffers, and the two port buffers
on the worst path from an input port to an output port took 204 ps at ``WC``, so the port buffers
stay at ``BUFx2``.

4.3 Layout results
------------------

The runs were made with the flow commands of ``syn/run_pnr.sh`` on a copy of the named revision,
with two or three threads each and several runs at a time on the machine's eight cores and 23 GB.
No complete ``make pnr`` of one revision has been run: the whole small build and the layouts of
``hz_axi_front`` and ``hz_refresh`` were run on the final RTL, and the other units keep their
layouts of earlier revisions whose RTL of the unit is the same as in the final RTL.

The placement step on the whole small build of revision eb2b72f, the final RTL, passed
``scripts/check_pnr.py --placed``. The following table gives its figures, with placement
parasitics and the propagated clock after clock tree synthesis.

=================================  ==================
Check                              Whole small build
=================================  ==================
Revision                           eb2b72f
Cells after synthesis              162,156
Hold buffers of clock tree step    6,547
Setup slack, slow corner (WC)      +9.3 ps
Hold slack, slow corner (WC)       +19.9 ps
Setup slack, fast corner (BC)      +681.8 ps
Hold slack, fast corner (BC)       +5.0 ps
=================================  ==================

The worst setup path runs from the input port ``i_axi_awlen`` through the AW decision of
``hz_axi_front`` to the output port ``o_axi_awready``, within the 600 ps port budgets of the top.
The worst hold paths end at registers of ``hz_csr``, ``hz_bank_timing`` and ``hz_prac`` at
``BC``, each at the 5 ps margin of the repair. This step stops after clock tree synthesis, so its wires are estimates from placement
and it has no routing check.

The following tables give the unit layouts, which passed every check of ``scripts/check_pnr.py``,
with the cells counted after synthesis.

=================================  ==================  ================  ================  ================
Check                              ``hz_axi_front``    ``hz_refresh``    ``hz_prac``       ``hz_sched``
=================================  ==================  ================  ================  ================
Revision                           2e90fb2             eb2b72f           4e4651a           401674b
Cells after synthesis              39,496              4,832             11,967            17,950
Hold buffers of clock tree step    4,130               43                1,112             40
Signal nets routed                 47,841 of 47,841    4,973 of 4,973    13,384 of 13,384  18,659 of 18,659
Router DRC violations              0                   0                 0                 0
Setup slack, slow corner (WC)      +64.2 ps            +344.6 ps         +1,045.6 ps       +277.8 ps
Hold slack, slow corner (WC)       +23.7 ps            +17.6 ps          +24.6 ps          +26.7 ps
Setup slack, fast corner (BC)      +740.2 ps           +1,363.4 ps       +1,308.3 ps       +1,309.8 ps
Hold slack, fast corner (BC)       +3.9 ps             +4.2 ps           +10.5 ps          +2.6 ps
=================================  ==================  ================  ================  ================

=================================  ================  ================  ================  ==================
Check                              ``hz_csr``        ``hz_req_queue``  ``hz_dfi_if``     ``hz_bank_timing``
=================================  ================  ================  ================  ==================
Revision                           60230b6           8c69ccd           87e1c12           586b792
Cells after synthesis              28,289            35,461            5,012             17,047
Hold buffers of clock tree step    907               92                813               1,079
Signal nets routed                 28,387 of 28,387  35,875 of 35,875  10,530 of 10,530  17,792 of 17,792
Router DRC violations              0                 0                 0                 0
Setup slack, slow corner (WC)      +696.2 ps         +907.8 ps         +1,155.0 ps       +830.3 ps
Hold slack, slow corner (WC)       +26.5 ps          +55.7 ps          +19.0 ps          +65.6 ps
Setup slack, fast corner (BC)      +1,363.3 ps       +1,363.7 ps       +1,362.3 ps       +1,583.0 ps
Hold slack, fast corner (BC)       +5.5 ps           +4.0 ps           +0.3 ps           +6.1 ps
=================================  ================  ================  ================  ==================

The layout of ``hz_axi_front`` was run with the settings of section 4.2 and with
``-allow_congestion`` still among the global routing arguments of ``syn/config.mk``. That option
acts only on overflows left after the congestion iterations, and global routing ended with none,
so the settings now in ``syn/config.mk`` were not run again on this unit. Its RTL is the same in
revision 2e90fb2 as in the final RTL. The RTL of ``hz_prac`` that is synthesized is the same in
revision 4e4651a as in the final RTL, which differs only in assertions that synthesis leaves
out. The RTL of ``hz_req_queue`` is the same in revision 8c69ccd, that of ``hz_csr`` and of the
packages it uses in revision 60230b6, that of ``hz_sched`` and its packages in revision 401674b,
and that of ``hz_dfi_if`` and ``hz_bank_timing`` in revisions 87e1c12 and 586b792.
``hz_bank_timing`` was laid out with an earlier input delay constraint and was timed again with
``syn/signoff.tcl`` after reading the current ``syn/constraint.sdc``. The first detailed routing of
``hz_req_queue`` was killed by the kernel's out-of-memory handler at 8.4 GB beside three other
layout runs, and the second ran from the global routing of the first. None of these layouts is an
ECO, and no ECO or metal-change script exists.

4.4 Netlist simulation
----------------------

Both checks of ``syn/gate_sim.sh`` passed on the small-build netlist of revision eb2b72f, the
final RTL. Every control output was known in all 64 cycles after reset from X in Icarus, and
``single_rw`` passed in Verilator on the same netlist, with the falling-edge flip-flops of the
data buffers. The checks ran as the first step of ``make pnr``, run with the same commands on a
copy of that revision.
