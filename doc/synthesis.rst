=========================
Synthesis and timing
=========================

1 Flow
======

``make synth`` runs the OpenROAD flow's synthesis on the full-size design for ASAP7 with the slang
front end (``syn/config.mk``), keeps the unit hierarchy, and times the netlist at the slow corner
(``WC``) against the 2857 ps clock of ``syn/constraint.sdc`` with ``syn/timing.tcl``. The RAM
wrapper ``hz_ram_1r1w`` instantiates the platform's 1R1W register-file macros when
``HZ_ASAP7_MACROS`` is defined, and ``syn/macros/`` holds simulation models of those macros. Input
and output ports have a maximum delay of 600 ps and a minimum delay of 50 ps.

The timing below is that of the mapped netlist before placement. Clocks are ideal and wires carry
no parasitics, and the reset net has no buffer tree yet, so the figures are an early check and not
sign-off. No timing exception is set.

2 Results
=========

Three ``make synth`` runs were made during this revision's work. The first, before the request queue
changes below, gave 593,697 cells, of which 48,925 are flip-flops and 23 are register-file macros.
Every unit met the clock except ``hz_req_queue``, whose worst register path was -3,294 ps. That
path ran from the read occupancy counts through the read cap compare, the round-robin split pick
of ``hz_axi_front`` and the new entry's wait and throttle lookups into the follow-wait compare and
the starving flag of every entry. Its logic alone took 2.26 ns before a net of fanout 736, so
buffering in layout could not have closed it.

The request queue now registers the follow vectors and the new requests' domain, throttle and wait,
and applies the follow minimum and the dependant capture one cycle later. The minimum gives the same
wait and starving sequence as before, and the dependant's throttle takes the budget and quota
updates of that cycle, so only the cycle in which a held entry first activates on its dependant's
pair moves (doc/interface.rst). The read room of each domain is a register. A synthesis of
``hz_req_queue`` alone, with 1,400 ps of input delay on the enqueue ports, went from -379 ps to
+1,185 ps on register paths and from -4,527 ps to +285 ps from the enqueue inputs.

The second run, on the RTL of that time, gave 607,257 cells, of which 49,371 are flip-flops and
23 are register-file macros. ``hz_axi_front`` failed by -1,725 ps and ``hz_req_queue`` by -984 ps,
both through one AND gate of ``hz_prac_quota`` that gated the phase bits with the live
periodic-mode flag and drove 386 loads in the queue and the front end with no buffer (2,315 ps).
The unit now drives the phase and at-quota bits straight from flops (doc/maintenance.rst), and a
third run, after that change and the write-cap turn debt of the scheduler, gave the results below:
609,268 cells, of which 49,499 are flip-flops and 23 are register-file macros. The following table
gives the registers and the worst slack of each unit at the slow corner before placement.

==================  =========  ==========
Unit                Registers  Slack (ps)
==================  =========  ==========
``hz_axi_front``    9,816      +430.0
``hz_req_queue``    12,343     -30.0
``hz_sched``        4,000      -110.8
``hz_refresh``      1,049      +1,056.3
``hz_bank_timing``  5,237      +1,112.4
``hz_csr``          7,659      +1,257.3
``hz_prac``         8,245      +1,526.4
``hz_dfi_if``       1,173      +1,874.3
==================  =========  ==========

Two paths still failed. In ``hz_sched`` the live domains of the read eligibility logic went into
the weight sum of the write-cap turn debt in the same cycle (2,899 ps). In ``hz_req_queue`` the reset
input, with its 600 ps input delay and 727 loads, gated the split requests of the read front end on
the way into the entries' charged domain (2,829 ps). The scheduler now registers the live domains
ahead of the weight sum, which delays the debt by one cycle, and the read front end gates its split
requests with a registered run flag, which holds them for one cycle after reset. These two changes
have not been synthesized, so the design is not shown to meet timing.

The table below gives the cell count of each unit from an earlier revision, for comparison with the
small build.

==================  =========  =========
Unit                Cells      Registers
==================  =========  =========
``hz_sched``        106,038    1,033
``hz_bank_timing``  100,297    5,237
``hz_req_queue``    92,264     13,295
``hz_axi_front``    67,048     9,715
``hz_csr``          49,954     7,298
``hz_prac``         17,854     3,316
``hz_dfi_if``       13,546     1,173
``hz_refresh``      5,810      762
==================  =========  =========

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

The small build of an earlier revision, before the quota unit drove its phase bits from flops and
before the write-cap turn and credit changes of the scheduler, was synthesized by the first step of
``make pnr`` and gave 142,307 cells, of which 16,966 are flip-flops and 29 are register-file
macros. Every unit met the clock before placement at the slow corner. The following table gives
the worst register slack of each unit and the cells of each unit of an older small build.

==================  ============  ============  ============
Unit                Slack (ps)    Small build   Full size
==================  ============  ============  ============
``hz_axi_front``    +871.8        37,005        67,048
``hz_csr``          +1,341.1      27,104        49,954
``hz_req_queue``    +611.4        17,179        92,264
``hz_bank_timing``  +1,607.3      16,229        100,297
``hz_sched``        +1,403.6      10,182        106,038
``hz_dfi_if``       +1,897.8      5,035         13,546
``hz_refresh``      +1,069.8      3,156         5,810
``hz_prac``         +1,782.6      3,102         17,854
==================  ============  ============  ============

The small build is still three times the 40,000 cells that one layout run can take here, because
the 512-bit read response FIFO of ``hz_axi_front`` (10,799 cells), the per-domain 64-bit counters
of ``hz_csr`` and the per-domain AR slots do not depend on the queue depths or the bank count.
``make pnr`` therefore lays out the small build unit by unit, and every unit is below 40,000 cells.

4 Layout
========

``make pnr`` runs ``syn/run_pnr.sh``, which uses the stock OpenROAD flow with ``syn/config.mk``
and ``syn/constraint.sdc`` for every run. ``HZ_REDUCED=1`` selects the small build and
``HZ_UNIT`` names the top module of the run. The script does the following:

#. It synthesizes the whole small build and simulates the netlist (``syn/gate_sim.sh``).
   Icarus runs ``dv/gate/tb_gate_reset.sv`` with the PDK's own cell models, so every flip-flop
   starts at X, and fails if any control output (valid, ready and enable outputs, PSLVERR, the
   domain-full outputs, and RLAST under RVALID) is unknown in the 64 cycles after reset.
   Verilator then runs the top-level test ``single_rw`` on the same netlist. Verilator cannot run
   the UDP tables of the cell library, so the flip-flops come from the PDK's ``dff.v`` and from
   ``dv/gate/asap7_dff.v``.
#. It runs the flow to the final layout for each unit, writes ``signoff.rpt`` with
   ``syn/signoff.tcl`` and checks it with ``scripts/check_pnr.py``.

The check fails when a report or one of its sections is missing, and unless every signal net with
two or more pins carries a wire, the last iteration of the detailed router ends with no DRC
violation, and the setup and hold slack at 350 MHz are non-negative at the slow (``WC``) and fast
(``BC``) corners, with the extracted parasitics of ``6_final.spef``. Every input and output port
has separate minimum and maximum delays (section 1).

4.1 Layout results
------------------

The layout runs were made unit by unit on the small build with two threads each, while other jobs
loaded the machine. ``hz_prac`` and ``hz_sched`` took close to two hours each. ``hz_refresh`` was laid out on an earlier
revision, and ``hz_prac`` and ``hz_sched`` on the revision before the phase-bit, write-cap turn
and credit changes, so these layouts do not hold the final RTL of those units. The following table
gives the checks of ``scripts/check_pnr.py`` for the three units that completed. Every one of them
passed.

=================================  ================  ================  ================
Check                              ``hz_refresh``    ``hz_prac``       ``hz_sched``
=================================  ================  ================  ================
Cells after synthesis              not recorded      11,897            12,339
Signal nets routed                 5,268 of 5,268    14,577 of 14,577  15,796 of 15,796
Router DRC violations              0                 0                 0
Setup slack, slow corner (WC)      +378.8 ps         +1,067.0 ps       +625.7 ps
Hold slack, slow corner (WC)       +24.4 ps          +55.8 ps          +64.0 ps
Setup slack, fast corner (BC)      +1,374.9 ps       +1,354.7 ps       +1,497.7 ps
Hold slack, fast corner (BC)       +4.1 ps           +1.0 ps           +3.6 ps
=================================  ================  ================  ================

An earlier run of ``hz_refresh`` with no hold margin ended with -0.4 ps of hold slack at the fast
corner, and a margin of 20 ps ran out of the hold buffers that the repair may insert, so
``syn/config.mk`` sets ``HOLD_SLACK_MARGIN`` to 5 ps. The first run of ``hz_sched`` stopped in
clock tree synthesis when hold repair reached the buffer limit at -25.2 ps. All 649 failing
endpoints started at an input port, because the input delays of the unit are counted from the
ideal clock while its flip-flops receive the clock 134 to 175 ps later at the slow corner. Larger
clock sink clusters for ``hz_sched`` alone (``syn/config.mk``) shortened the tree enough for the
repair to finish with 2,520 hold buffers.

The other five units did not complete. ``hz_bank_timing`` passed clock tree synthesis and global
routing (no overflow, no setup or hold violation after repair) and was stopped before detailed
routing. ``hz_axi_front`` was stopped in the hold repair of clock tree synthesis, in which the worst
hold slack at the write-data pins of the read data buffer macros had moved only from -407 ps to
-354 ps after about 2,000 repair iterations. ``hz_req_queue`` and ``hz_csr`` were not laid out.
``hz_dfi_if`` has 3,651 pins, which do not fit the perimeter of the die that the default
utilization of 40 percent gives (1,708 pin positions). A run at 8 percent utilization with the
clock sink clusters of ``hz_sched``, both given on the command line, placed the design and then
stopped in the hold repair of clock tree synthesis at the buffer limit: 786 endpoints, the worst
moving from -216 ps to -151 ps with 1,790 hold buffers, all at registers fed straight from input
ports. The unit constraints count the input delays from the ideal clock, so such a unit needs hold
buffers that a whole-chip layout would not need. Modelling the clock insertion delay in the unit
input delays is the fix that was not made.

The small build of the revision given in section 3 passed both netlist simulations of section 4:
every control output was known in all 64 cycles after reset from X in Icarus, and ``single_rw``
passed in Verilator. The top-level testbench and its reference model follow the geometry of
``hz_pkg``, which the netlist test needs. The netlists of the final RTL have not been simulated.
