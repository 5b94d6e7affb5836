=============================
tb_dram DDR5 subchannel model
=============================

1 Design
========

``tb_dram`` models one DDR5 subchannel of two ranks (8 bank groups of 4 banks each) together
with the CA encoder and the DFI PHY. It samples both command slots and the DFI write and read
enables on every rising edge of ``i_clk``, checks each command against the bank state and the
timing rules, stores write data, returns read data and drives ``ALERT_n`` from exact per-row
activation counters.

The model counts controller cycles from the first rising edge of ``i_clk`` (cycle 0). A command
in cycle ``c`` at phase ``p`` is placed at nCK ``8c + p``, and every rule is checked in nCK. The
files are listed in ``dv/models/tb_dram.f``, which a testbench file list includes with ``-f``.

2 Ports
=======

The ports follow the top-level command and DFI ports of ``hz_ddr5_mc`` with the direction
reversed, as listed below.

=========================== ======== ==========================================================
Port                        Dir      Description
=========================== ======== ==========================================================
``i_clk``, ``i_rst_n``      in       controller clock and reset
``i_cmd0_*``                in       slot 0, the ten fields of ``o_cmd0_*``
``i_cmd1_*``                in       slot 1, the ten fields of ``o_cmd1_*``
``i_dfi_wrdata_en``         in       write data valid
``i_dfi_wrdata``            in       512-bit write burst
``i_dfi_wrdata_mask``       in       byte mask, 1 leaves the byte unwritten
``i_dfi_rddata_en``         in       read enable, one per RD or RDA
``o_dfi_rddata_valid``      out      read burst valid
``o_dfi_rddata``            out      512-bit read burst
``o_alert_n``               out      ALERT_n of both ranks
=========================== ======== ==========================================================

3 Normal operation
==================

3.1 Commands
------------

Commands of one cycle are taken in nCK order. A command with an unknown type is reported and
dropped. While ``i_rst_n`` is low the model ignores the command and DFI inputs, clears the PHY
queues and stops the refresh check. Bank state, row counters, memory contents and ``ALERT_n``
belong to the DRAM and are kept across a controller reset.

3.2 Data
--------

Memory is stored sparsely, one 512-bit entry per written 64-byte block, with the block address
``{row, rank, bank, column[9:4], bank group}`` (AXI address bits [33:6]). An unwritten block
reads as the initial pattern, in which 64-bit word ``k`` (word 0 in bits [63:0]) of the block at
byte address ``A`` is ``{32'(A[33:6]), 32'h5A00_0000 | k}``.

A WR in cycle ``c`` expects ``i_dfi_wrdata_en`` in cycle ``c + t_wrdata`` exactly, and the burst
is merged under its mask in that cycle. A RD in cycle ``c`` expects ``i_dfi_rddata_en`` in cycle
``c + t_rddata_en`` exactly. The burst is read from memory in the cycle of the enable and is
returned with ``o_dfi_rddata_valid`` ``PHY_RDLAT`` cycles later, in command order. A WR that was
issued after the RD but whose data lands first is not seen by that RD. An enable with no
matching command is reported and returns a burst of zeros.

3.3 Row counters and ALERT_n
----------------------------

Every ACT increments the count of its (rank, bank, row). A rank asserts its ALERT when one of
its rows reaches the threshold, and ``o_alert_n`` is low while either rank asserts. The rank
releases its ALERT when it has received the programmed number of RFMab, either in the cycle
after the last one (``RECEIPT``) or in the first cycle that starts at or after the end of that
RFM's service time (``END``). After a release the rank asserts again only after it has seen
``DRAM_ABO_DELAY`` activations and while one of its rows is still at or above the threshold.

Each RFMab sets to zero the count of the highest-count row of every bank of its rank (the lowest
row number on a tie). REFab and REFsb do not change the counts. ``o_alert_n`` changes in the
cycle after the command that caused it.

4 Checks
========

Each violation prints one line with the cycle, the rule name, the command and the earlier
command, and is counted under its rule name. The first 1000 lines are printed, and every
violation is counted. The rules and their names are listed below.

======================== ===========================================================================
Rule                     Checked condition
======================== ===========================================================================
``slot``                 slot 0 carries RD, RDA, WR, WRA at ``COL_PHASE``, slot 1 the others at
                         ``ROW_PHASE``, and the type is known
``CA overlap``           ACT and column commands take their nCK and the next, the others one nCK,
                         and no two commands share an nCK
``trace``                ACT, PRE and column commands carry a domain, maintenance commands none
``bank state``           ACT to a closed bank, PRE and column commands to an open bank, REFab and
                         RFMab with every bank of the rank closed, REFsb with its bank set closed
``column``               column bits [3:0] are zero
``row range``            the row is below ``DRAM_ROWS_PER_BANK``
``tRCD`` ... ``tRFM``    every rule of the timing register set, listed in 4.1
``DQ overlap``           bursts occupy DQ for 8 nCK from CL after a RD or CWL after a WR and never
                         overlap
``tRTRS``                bursts of different ranks are at least tRTRS nCK apart on DQ
``wrdata``               write data arrives exactly ``t_wrdata`` cycles after its WR
``rddata_en``            the read enable arrives exactly ``t_rddata_en`` cycles after its RD
``refresh postpone``     refreshes owed at an interval boundary, limit plus one
``refresh pull-in``      refreshes issued ahead, limit plus one
``refresh mode``         REFsb in all-bank mode, or REFab in same-bank mode
``ALERT RFM``            the first RFMab on the subchannel after ``ALERT_n`` falls is within the
                         ALERT-to-RFM bound (4.3)
``ALERT RFM rank``       the first RFMab of each rank after ``ALERT_n`` falls is within the bound of
                         that rank (4.3)
``tABO_ACT``             no ACT after cycle ``fall + 63`` (180 ns) until ``ALERT_n`` is released
======================== ===========================================================================

4.1 Timing rules
----------------

Timing values come from ``set_timing`` and are spacings in nCK between two commands, as given in
the following table.

============== =============================================================================
Rule           Spacing
============== =============================================================================
``tRCD``       ACT to RD, RDA, WR or WRA of the bank
``tRP``        PRE, PREA or PREsb (or the implicit precharge of RDA and WRA) to ACT, REFab,
               REFsb or RFMab of the bank
``tRAS``       ACT to the precharge of the bank
``tRC``        ACT to ACT of the bank
``tRRD_L``     ACT to ACT, same rank and bank group
``tRRD_S``     ACT to ACT, same rank, other bank group
``tFAW``       the fifth ACT of a rank after the first of the previous four
``tCCD_L``     RD to RD, same rank and bank group
``tCCD_L_WR``  WR to WR, same rank and bank group
``tCCD_S``     RD to RD or WR to WR, same rank, other bank group
``tWR``        WR to the precharge of the bank, CWL + 8 + tWR
``tRTP``       RD to the precharge of the bank
``tRTW``       RD to WR, same rank
``tWTR_L``     WR to RD, same rank and bank group, CWL + 8 + tWTR_L
``tWTR_S``     WR to RD, same rank, other bank group, CWL + 8 + tWTR_S
``tRDRD_dr``   RD to RD, other rank
``tWRWR_dr``   WR to WR, other rank
``tRDWR_dr``   RD to WR, other rank
``tWRRD_dr``   WR to RD, other rank
``tRFC1``      REFab to any command of the rank
``tRFCsb``     REFsb to ACT, REFab, REFsb or RFMab touching its bank set
``tRREFD``     REFsb to REFsb or ACT of another bank set of the rank
``tRFM``       RFMab to any command of the rank
============== =============================================================================

The implicit precharge of RDA is placed at ``max(RD + tRTP, ACT + tRAS)`` and that of WRA at
``max(WR + CWL + 8 + tWR, ACT + tRAS)``. The bank counts as closed from the column command on.

4.2 Refresh obligations
-----------------------

``set_refresh_check`` starts a grid of ``t_refi`` cycles at the cycle of the call. Each rank
(each rank and bank set in same-bank mode) starts owing the postponement limit, gains one
refresh owed at every boundary and pays one per REFab (REFsb of the set). Because the model grid
cannot be aligned with the controller's own grid, each limit is checked with one interval of
slack. A controller reset stops the check, and the testbench starts it again when refresh is
enabled.

4.3 ALERT
---------

Every fall of ``o_alert_n`` on the subchannel is checked, counted from the first cycle in which it
is low (cycle f). An ALERT that rises again on the other rank while the wire is already low adds no
new bound. The controller starts its episode in cycle a = f + 3. The first RFMab of each
rank and the first RFMab on the subchannel must meet the ALERT-to-RFM bound of Refresh, RFM and
ALERT Back-Off, section 3.2. The model takes the bound in cycle f from the timing values of
``set_timing`` and from the stop bound and refresh mode of ``set_alert_bound``. Until
``set_alert_bound`` is called, the model takes all-bank mode and a stop bound of 34.

An RFMab on the bus at or before a + 2 was decided before the episode, so it is not taken as the
rank's first RFMab. It moves the limit of its rank by the tRFM rule of section 3.2.

The limit of a rank is the latest of the rules of that section that apply to it. The model
applies them from the command bus as follows:

* The first rule applies to every rank.
* A REFab or REFsb on the bus at or before a + 2 is the refresh in progress at a.
* The last RFMab on the bus at or before a + 2 gives the tRFM rule.
* A refresh on the bus after a + 2 is taken as the unit of a forced claim held at a. A refresh
  job whose REF is decided at or after a is abandoned for the RFM unless the rank holds a forced
  claim, and a rank that owes RFMs makes no new claim, so such a refresh can only belong to that
  unit. The model takes the first unit after a + 2 as the forced one: one REFab, or REFsb in bank
  index order up to index 3, the first of them at index 0 or at the index after the rank's
  previous REFsb. Every later refresh of the rank moves nothing.

A refresh in progress and a forced claim exclude each other between the ranks, so for one fall
only one rank can be extended by a refresh. When both ranks have a refresh that would move the
limit, only the rank whose refresh was on the bus first is extended, and the other rank keeps the
first rule.

For the first RFMab on the subchannel, each rank with no refresh in progress and no forced unit
gives a limit from the first rule and its own tRFM rule, and the earliest of these applies (of both
ranks when neither is free of a refresh). When both ranks are inside tRFM at a, only the limits of
the ranks are checked.

The bus alone cannot show whether the unit after a + 2 was forced. A claim depends on the
controller's refresh debt, on its own interval grid and on the window W, which is computed from
the stop bound and the RFM count, and none of these is seen on the command bus. The check
therefore accepts one such unit per fall as forced, and a refresh that starts after a + 2 without
a claim passes when it is the first unit. That no unforced refresh starts after detection is
checked by the ALERT tests of the maintenance set in the top-level testbench, not by the model.

Neither check is made for a fall whose timing values lie outside the range for which section 3.2
states the bound. The summary counts such falls. An episode that overlaps a controller reset is
reported in the summary and is not checked, because the controller starts serving it only after
its post-reset quiet time. A rank that is still owed its RFMab when the wire falls again keeps the
earlier limit. A waiver given for a fall, or a controller reset, lifts the limit of both ranks for
that fall.

5 Configuration
===============

The plusargs below are read when the model is first used.

========================= ========== ========================================================
Plusarg                   Default    Meaning
========================= ========== ========================================================
``+DRAM_ALERT_TH=N``      64         row count that asserts ALERT (64, 128 or 255 in the tests)
``+DRAM_RFM_NEEDED=N``    1          RFMab that release ALERT (1, 2 or 4)
``+DRAM_ABO_DELAY=N``     RFM_NEEDED activations before a rank may assert again
``+DRAM_TRFM_NS=N``       350        RFM service time, 195, 275 or 350 ns (546, 770, 980 nCK)
``+DRAM_RELEASE=X``       RECEIPT    ``RECEIPT`` or ``END`` of the last RFM's service time
``+PHY_RDLAT=N``          2          cycles from ``i_dfi_rddata_en`` to read data, at least 1
``+DRAM_ROWS_PER_BANK=N`` 65536      rows per bank
========================= ========== ========================================================

Note that ``DRAM_TRFM_NS`` sets only the DRAM's own release time. The controller's RFM spacing
is checked against ``t_rfm`` from ``set_timing``.

6 Functions
===========

The testbench calls the functions below hierarchically on the instance.

=============================================== ==============================================
Function                                        Use
=============================================== ==============================================
``set_timing(timing_cfg_t t)``                  timing values the controller was programmed with
``set_alert_bound(stop_bound, sb)``             stop bound and refresh mode the controller was
                                                programmed with
``set_refresh_check(on, postpone, pullin, sb)`` start or stop the refresh check
``set_prac(th, needed, delay, trfm_ns, end)``   change the ALERT settings in a test
``set_phy_rdlat(cycles)``                       change the read latency
``error_count()``                               all violations
``rule_error_count(rule)``                      violations of one rule
``report()``                                    summary of commands, ALERTs, RFMs and violations
``cycle_now()``                                 current model cycle
``alert_count()``                               falls of ``o_alert_n``
``rfm_count()``                                 RFMab received
``get_rfm_cycles(q)``, ``get_rfm_ranks(q)``     cycle and rank of every RFMab, in order
``max_row_count()``                             highest count any row has reached
``row_count(rank, bg, ba, row)``                current count of one row
``act_count(domain)``, ``act_total()``          ACTs per trace domain and in all
``peek(block)``                                 stored burst or initial pattern of a block
=============================================== ==============================================

7 Self-test
===========

``make unit-tb_dram`` builds ``dv/unit/tb_dram`` and runs every test on seed 7. Each timing rule
is run twice on one command sequence, once with the rule set to the spacing in the sequence
(``rule_<rule>_ok``, no violation) and once with the rule one nCK longer (``rule_<rule>_bad``,
exactly one violation of that rule). The other tests are listed below. The ALERT tests send rank 1
its RFMab one cycle after rank 0's, as the controller serves both ranks in every episode. They run
at the reset timing and the model's default stop bound of 34, at which the first rule of the
ALERT-to-RFM bound is ``fall + 63``.

=========================== ==========================================================================
Test                        Expected result
=========================== ==========================================================================
``state_*``                 one ``bank state`` violation each
``legal_mix``               every command type, streams at tCCD_S, rank switches, no violation
``legal_random``            600 random reads and writes with masks, data checked, no violation
``data``                    initial pattern, masked writes and read back, ``PHY_RDLAT`` of 2 and 3
``wrdata_late``             two ``wrdata`` violations (missing, then unexpected)
``rddata_en_*``             two or one ``rddata_en`` violations
``refresh_*``               legal all-bank and same-bank grids, and one case per refresh rule
``alert_th64``              ALERT at the 64th ACT, released by one RFM
``alert_th128``             ALERT at the 128th ACT, released by the second RFM, ACT at ``fall + 63``
``alert_end``               four RFMs, released at the end of the 195 ns service time
``alert_late_rfm``          one ``ALERT RFM`` violation, and one ``ALERT RFM rank`` violation per rank
``alert_rank_ok``           rank 1 takes its first RFMab in cycle ``fall + 63``, no violation
``alert_rank_late``         rank 1 one cycle later, one ``ALERT RFM rank`` violation
``alert_rank_refab``        REFab on rank 1 three cycles before the fall, its RFMab one cycle after
                            tRFC1 ends, no violation
``alert_rank_refab_late``   as above one cycle later, one ``ALERT RFM rank`` violation
``alert_rank_rfm``          RFMab on rank 1 three cycles before the fall, its next RFMab one cycle
                            after tRFM ends, no violation
``alert_rank_rfm_late``     as above one cycle later, one ``ALERT RFM rank`` violation
``alert_rank_forced``       REFab on rank 1 in cycle ``fall + 6``, its RFMab tRFC1, tRP and two cycles
                            later, no violation
``alert_rank_forced_late``  as above one cycle later, one ``ALERT RFM rank`` violation
``alert_rank_two_refab``    a second REFab after the forced one and the RFMab at the limit the second
                            would give, one ``ALERT RFM rank`` violation
``alert_rank_sb``           REFsb 1 on rank 1 before the fall, 2 and 3 after ``fall + 5``, the RFMab
                            tRFCsb, tRP and two cycles after REFsb 3, no violation
``alert_rank_sb_late``      as above one cycle later, one ``ALERT RFM rank`` violation
``alert_rank_sb_extra``     a further REFsb 0 after the unit and the RFMab at the limit it would give,
                            one ``ALERT RFM rank`` violation
``alert_rank_both``         REFab on rank 1 in progress and a REFab on rank 0 in cycle ``fall + 21``,
                            each RFMab at the limit its refresh would give, one ``ALERT RFM rank``
                            violation (rank 0) and one ``ALERT RFM`` violation
``alert_act_window``        one ``tABO_ACT`` violation
``abo_delay``               second ALERT only after three activations
``reset_keeps_state``       open bank and ALERT kept across a controller reset, late RFM not reported
=========================== ==========================================================================
