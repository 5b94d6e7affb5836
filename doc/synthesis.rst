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

Two ``make synth`` runs are recorded. The later one was made on the revision before the periodic
quotas, the heavy-hitter attribution, the dependant rule of the queues, the oldest-first service
of starving entries and the staged refresh windows were added, so it does not describe the current
RTL, which has not been synthesized as a whole. That run gave 481,981 cells, of which 42,193 are
flip-flops and 23 are register-file macros, and every endpoint met the clock at the slow corner
with a worst slack of 300 ps (``hz_req_queue``, hazard link register). Its worst slack per unit
was 552 ps (``hz_axi_front``), 1,140 ps (``hz_bank_timing``), 855 ps (``hz_sched``), 1,887 ps
(``hz_dfi_if``), 1,284 ps (``hz_refresh``), 1,939 ps (``hz_prac``) and 1,243 ps (``hz_csr``).
The table below gives the cell count of each unit from the earlier run, on the revision before
the activation credits of the row pick and the REFsb rank block. It contains 452,816 cells. Both
are far above the 40,000 cells that one layout run can take here, so ``make pnr`` lays out the
small build unit by unit (section 3).

==================  =========  =========  ==========  =====================================
Unit                Cells      Registers  Slack (ps)  Worst path
==================  =========  =========  ==========  =====================================
``hz_sched``        106,038    1,033      967         stage 2 class and age pick to grant
``hz_bank_timing``  100,297    5,237      1,138       issued bus to rank readiness
``hz_req_queue``    92,264     13,295     281         reset input to hazard link register
``hz_axi_front``    67,048     9,715      552         AWUSER to write-full flag
``hz_csr``          49,954     7,298      1,243       APB address to counter high word
``hz_prac``         17,854     3,316      1,954       reset input to periodic slot counter
``hz_dfi_if``       13,546     1,173      1,887       reset input to issue stage register
``hz_refresh``      5,810      762        1,737       bank open state to catch-up register
==================  =========  =========  ==========  =====================================

Every endpoint meets the clock at the slow corner, and the worst slack of the design is 281 ps.
The paths named in the design review (stage 2 pick, hazard compare, readiness from 64 banks,
budget throttle broadcast and the 64-bit counters) are all among the reported units and all meet
timing before placement. The three reset paths show that the synchronous reset must be buffered
in layout before the reported slack can be trusted.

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

The small build was synthesized with ``HZ_REDUCED=1 bash syn/run_synth.sh`` and gave 119,204
cells, of which 15,212 are flip-flops and 29 are register-file macros. The worst slack before
placement was +716 ps at the slow corner. The following table gives the cells of each unit.

==================  ============  ============
Unit                Small build   Full size
==================  ============  ============
``hz_axi_front``    37,005        67,048
``hz_csr``          27,104        49,954
``hz_req_queue``    17,179        92,264
``hz_bank_timing``  16,229        100,297
``hz_sched``        10,182        106,038
``hz_dfi_if``       5,035         13,546
``hz_refresh``      3,156         5,810
``hz_prac``         3,102         17,854
==================  ============  ============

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

One layout has been started, of ``hz_sched`` at the small build (9,983 cells, 41 percent
utilization), with two threads. Floorplan, placement, clock tree synthesis and global routing
completed in about 35 minutes. After global routing, with parasitics estimated from the global
routes, the worst setup slack was +752 ps and no endpoint violated setup or hold. The first
iteration of the detailed router ended with 4,519 DRC violations, and the router was then stopped
by the kernel's out-of-memory killer at 3.6 GB while other jobs filled the 23 GB of the machine.
No unit has therefore been routed to completion, and the sign-off checks have not passed on any
layout yet. The Icarus reset check of section 4 passed on the synthesized small build. The
Verilator run of ``single_rw`` on that netlist has not been completed, because its build was
stopped to free memory.
