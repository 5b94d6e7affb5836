==========
Coverage
==========

1 Measurement
=============

The test binaries of ``make test`` are built with Verilator line, branch and cover-point coverage
(``--coverage-line --coverage-user``), so one build and one run of the test suite serve both the
tests and the coverage figures. Each run of a test writes its own data file, named after its
binary, test, seed and plusargs, through ``scripts/cov_run.sh``. ``make coverage`` merges the files
with ``verilator_coverage``, writes an annotated copy of the sources to ``coverage/annotated`` in
the build folder, and checks the merged file with ``scripts/coverage.py``. When no data is found,
``make coverage`` runs ``make test`` first. ``COVERAGE=0`` builds the tests without coverage.

The unit testbench of ``hz_bank_timing`` is always built without coverage, because it compiles to
one very large function that takes over an hour to build with it. The top-level tests give the
coverage of ``hz_bank_timing``.

A point is a Verilator line block or branch of a file in ``rtl/``, counted once over all instances
and all testbenches, and it is hit when any instance in any run hit it. The target is at least 90
percent of the line points, at least 90 percent of the branch points, and every cover point of the
test plan (section 3) hit by at least one run. ``make coverage`` fails when any of the three is
missed. The script also fails on a missing or empty data file, a line of the merged file that it
cannot parse, a point of an unknown type, a cover point of ``dv/cov/hz_cov_points.sv`` that is
absent from the data, an exclusion that matches nothing, and a file with no points left. A run
stopped by an assertion or a time-out writes no data, so its points count only if another run hit
them.

2 Exclusions
============

Every exclusion is a line of ``dv/cov/exclusions.txt`` with its reason. A ``guard`` or ``line``
exclusion drops RTL lines from the percentages, and a ``cover`` exclusion drops one cover point,
by name, from the cover point target. No cover point is excluded. The following table gives the
exclusions.

=====================  ===========================================================================
Exclusion              Reason
=====================  ===========================================================================
```ifndef SYNTHESIS``  Assertions, their monitor counters and simulation checks. They are not part
blocks of ``rtl/``     of the design, and a failing assertion stops the test, so their error
                       branches are never hit in a passing run.
=====================  ===========================================================================

The ASAP7 macro branch of ``hz_ram_1r1w`` (```ifdef HZ_ASAP7_MACROS``) is not compiled in
simulation and has no points, so it needs no exclusion.

3 Cover points
==============

The cover points of the test plan are ``cover property`` statements in
``dv/cov/hz_cov_points.sv``, bound into ``hz_ddr5_mc`` by ``dv/cov/hz_cov_bind.sv`` and compiled
into the top-level testbench only. They read the top-level ports, the issued command bus and the
nets between the units, never the state inside a unit. Refresh postponement and pull-in are judged
from the command bus against the interval boundaries: a refresh that follows a whole interval
without one on its rank counts as postponed, and one beyond the refreshes of an interval (one
REFab or four REFsb) counts as pulled in. Verilator returns no figures from ``get_coverage()``, so
the counts are read from the data file. ``make coverage`` lists every cover point that no run hit,
by name, and fails if any is not excluded. The following table gives the points.

===================================  ======================================================
Cover point                          Condition
===================================  ======================================================
``c_alert_in_refresh``               Episode starts while a rank is inside tRFC1 or tRFCsb
``c_alert_in_refab``                 The same in all-bank refresh mode
``c_alert_in_refsb``                 The same in same-bank refresh mode
``c_alert_second_in_burst``          ALERT_n falls again while activations are stopped
``c_alert_writes_turnaround``        Direction changes with writes queued during an episode
``c_alert_writes_pending``           Episode starts in write mode with writes queued
``c_episode_first``                  Episode starts with none active
``c_episode_followon``               Follow-on episode starts
``c_episode_rfm_1``, ``_2``, ``_4``  RFMab of a demand episode at each RFM count
``c_alert_periodic``                 ALERT in periodic mode
``c_periodic_rfm``                   Scheduled RFMab in periodic mode
``c_periodic_late``                  Scheduled command issued late
``c_budget_change_in_flight``        Live budget changes with requests queued
``c_reset_banks_open``               Reset asserted with banks open
``c_reset_requests_queued``          Reset asserted with requests queued
``c_refab``, ``c_refsb``             Each refresh kind issued
``c_refab_postponed``,               Each refresh kind after a postponement
``c_refsb_postponed``
``c_refab_pulled_in``,               Each refresh kind pulled in
``c_refsb_pulled_in``
``c_rfm_after_refresh``              RFMab in the cycle a refresh of its rank ends
``c_bresp_slverr``, ``_decerr``      Each B error response
``c_rresp_slverr``, ``_decerr``      Each R error response
``c_pslverr_write``, ``_read``       PSLVERR on an APB write and on a read
``c_dir_write_high``                 Write mode entered at the high watermark
``c_dir_write_urgent``               Write mode entered for an urgent write
``c_dir_write_starving``             Write mode entered for a starving write
``c_dir_write_cap``                  Write mode entered for a domain at its write cap
``c_dir_write_idle``                 Write mode entered after the read idle time
``c_dir_read_low``                   Read mode entered at the low watermark
``c_dir_read_no_write``              Read mode entered with no eligible write
``c_throttle_set``                   A (domain, bank) pair reaches its budget
``c_throttle_two_domains``           Two domains at budget at once
``c_throttle_released``              Interval boundary with a domain at budget
``c_quota_set``                      A pair reaches its periodic quota
``c_quota_over``                     A live quota setting exceeds the cap
===================================  ======================================================

The direction points classify the cycle in which the direction changes by the queue state one
cycle earlier, in the order of the table, so a change with several triggers counts once, under the
first.

4 Results
=========

The figures below come from ``make test`` and ``make coverage`` of revision 587732e, run by
``.ci/run`` on a clean clone on an 8-core machine. The run contains every unit and top-level test
of the suite (729 runs). The unit tests of ``hz_bank_timing`` run without coverage (section 1), and
so do the top-level tests of the small build, whose RTL is the same. The following table gives the
result of ``scripts/coverage.py`` on the merged file.

=================  ==========  ===========  ============  =======
Measure            Hit         Total        Excluded      Result
=================  ==========  ===========  ============  =======
RTL line points    592         598          71            99.0 %
RTL branch points  784         794          88            98.7 %
Cover points       42          42           none          100 %
=================  ==========  ===========  ============  =======

Every cover point of section 3 was hit. The least covered files are ``hz_refresh_window.sv`` (6 of
7 points), ``hz_csr.sv`` (51 of 57), ``hz_sched_elig.sv`` (16 of 17), ``hz_refresh_seq_cmd.sv`` (33
of 34), ``hz_sched_dir.sv`` (66 of 68), ``hz_refresh_alert_check.sv`` (60 of 62),
``hz_refresh_policy.sv`` (57 of 58) and ``hz_refresh_seq.sv`` (121 of 123). The points not hit are
listed at the end of ``build/coverage/report.txt``. Six are in the functions of ``hz_csr.sv`` that
give the width and position of each timing register, which are evaluated at elaboration, and one is
the saturation of the quiet-window cycle counter of ``hz_refresh_window.sv``, which the window of
no test is long enough to reach. The two of ``hz_sched_dir.sv`` are the saturation of the read idle
counter and of the solo turn debt, which no test reaches either. The others are single cases of the
refresh unit's sequencer, policy and ALERT checker and of the eligibility filter, which were not
read further.
