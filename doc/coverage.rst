Code coverage
=============

Coverage is measured on the RTL under ``rtl/`` with Verilator line coverage
(``--coverage-line``) and user coverage (``--coverage-user``). Line coverage
places a point on every statement block. Verilator marks the arms of an ``if``
or ``case`` that has more than one arm on a line as branch points, and these
are reported as branches. User coverage counts the ``NRC_COVER`` properties of
the RTL. Neither the RTL nor the testbenches contain a covergroup. Testbench
files are never counted.

The requirements ask for 90 % of the lines and of the branches, every
exclusion with a reason, and every cover point hit.

Measurement
-----------

Coverage comes from the one test run of ``make test``. ``dv/run_tests.py``
builds every testbench (``dv/unit/*``, ``dv/top`` and ``dv/top4``) once with
both coverage options and runs every line of its ``tests.txt``. Each test
writes ``coverage.dat`` in its own run folder under ``build/test``. The same
run builds the whole RTL once more with every uninstantiated module as a top
and runs it for zero cycles (``build/test/inventory``). Its counts are
cleared, so a module or file that no testbench reaches still counts as
missed.

``make coverage`` runs no test. ``dv/coverage/report.py`` fails when
``build/test`` holds no finished run. Otherwise it merges the data with
``verilator_coverage --write``, writes ``line.info`` and ``branch.info`` with
``--filter-type`` and ``--write-info``, writes annotated sources, keeps the
files under ``rtl/``, applies the exclusions and writes
``build/test/coverage/summary.txt``.

A line or branch counts as hit when any instance in any test executed it.

A test that fails still writes its data. Every testbench is linked with
``dv/coverage/write_on_stop.cpp``, which replaces the Verilator library's
``vl_stop`` (``-DVL_USER_STOP``). A ``$fatal``, a ``$stop``, a failed
assertion or a watchdog then writes the coverage file before the simulation
exits with an error. The data of failing tests, known failures among them, is
counted, and the summary names those tests. The target fails when line or
branch coverage is under 90 %, when a cover point is never hit, or when a test
left no data file, which only a test stopped at the wall-clock limit or a
crash can do.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line as
``<rtl file>:<line>[-<line>] "<text of the first line>" <reason>``. The report
stops with an error when the first line no longer holds that text, so an
exclusion must be moved by hand when the RTL above it changes. The only
exclusions are the default arms of three state machines whose states cannot
reach them (``nrc_framer_grid``, ``nrc_calseq`` and ``nrc_timing``).

Results
-------

``make coverage`` on the data of ``make test`` from ``.ci/run`` in a clean clone
measured 1,953 of 1,956 lines (99.8 %) and 1,623 of 1,663 branches (97.6 %),
with all 20 cover points hit. The cover points that no earlier
test reached are hit by these tests:

.. list-table::
   :header-rows: 1

   * - point
     - test
     - what reaches it
   * - ``drift_disable_seen``, ``track_mute_seen`` (``nrc_fe_ctrl``)
     - ``offtrack_mute``
     - a fade to 30 % for 6,000 bits stays off-track past the hold budget,
       so the flag is muted and the drift check disabled
   * - ``c_truncate`` (``nrc_framer_packer``)
     - ``framer_clear``, ``framer_clear_sweep``
     - the beam is disabled in mid-frame, and the open frame is closed with a
       truncated beat
   * - ``restart_seen`` (``nrc_fe_ctrl``)
     - ``late_signal``
     - a beam silent since it was enabled gets a signal and restarts its
       warm-up

.. list-table:: Cover points
   :header-rows: 1

   * - module
     - point
     - hits
   * - ``nrc_posteq``
     - ``restore_seen``
     - 543
   * - ``nrc_fe_ctrl``
     - ``defect_seen``, ``drift_disable_seen``, ``restart_seen``, ``track_mute_seen``
     - 543, 51, 11, 11
   * - ``nrc_framer_grid``
     - ``c_early_slip``, ``c_late_slip``, ``c_excused_miss``, ``c_later_better``
     - 1, 7, 52, 5
   * - ``nrc_framer_packer``
     - ``c_truncate``
     - 103
   * - ``nrc_outbuf``
     - ``c_mark``, ``c_boundary_drop``, ``c_full_stream``
     - 11, 1, 7,626
   * - ``nrc_preeq``
     - ``first_new_mode``, ``saturated_high``
     - 201, 2,564
   * - ``nrc_preeq_ctrl``
     - ``write_while_pending``, ``request_while_pending``,
       ``swap_with_mode_change``
     - 2,530, 422, 419
   * - ``nrc_nco``
     - ``c_strobe_at_zero``, ``c_negative_carry``
     - 273,541, 1,782

Gaps
----

The report lists every line and branch line that no test reached. In the run
above these are the following. Their causes have not been analysed one by one
for the merged design.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - file
     - lines and branch lines not reached
   * - ``nrc_posteq``
     - lines 441 to 442, branches 391 to 392 and 443 to 444
   * - ``nrc_viterbi_acs``
     - branches 137, 139 and 150, the failure arms of ``spread_ok`` and
       ``winners_ok``, which only the ``metric_spread`` and ``single_winner``
       assertions call, so they run only when an assertion fires
   * - ``nrc_viterbi_best``
     - branches 26 to 27
   * - ``nrc_fe_ctrl``
     - branches 330, 352, 355 and 357 to 358
   * - ``nrc_framer``
     - branch 91
   * - ``nrc_framer_packer``
     - branches 245 and 247 to 249
   * - ``nrc_calseq``
     - line 447, branches 321, 412 to 413, 441 to 451 and 454 to 455
   * - ``nrc_preset_table``, ``nrc_qmon_hist``, ``nrc_qmon_pattern``
     - branches 48, 28 and 90
