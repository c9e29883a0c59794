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
reach them (``nrc_framer``, ``nrc_calseq`` and ``nrc_timing``).

Results
-------

The figures below were measured by ``make coverage`` on a clone of commit
``8f557db``. The RTL changed after that commit (mainly ``nrc_framer``
and ``nrc_timing``), so they must be measured again before they are quoted for a
later tree.

.. list-table::
   :header-rows: 1

   * - directory
     - lines hit
     - lines
     - branches hit
     - branches
   * - ``rtl/detect``
     - 507 of 512
     - 99.0 %
     - 321 of 329
     - 97.6 %
   * - ``rtl/fe``
     - 250 of 259
     - 96.5 %
     - 108 of 114
     - 94.7 %
   * - ``rtl/frame``
     - 170 of 171
     - 99.4 %
     - 244 of 261
     - 93.5 %
   * - ``rtl/lib``
     - 7 of 7
     - 100 %
     - 16 of 16
     - 100 %
   * - ``rtl/preeq``
     - 64 of 64
     - 100 %
     - 73 of 73
     - 100 %
   * - ``rtl/shared``
     - 265 of 266
     - 99.6 %
     - 321 of 338
     - 95.0 %
   * - ``rtl/timing``
     - 196 of 198
     - 99.0 %
     - 219 of 219
     - 100 %
   * - ``rtl/top``
     - 312 of 312
     - 100 %
     - 281 of 281
     - 100 %
   * - total
     - 1,771 of 1,789
     - 99.0 %
     - 1,583 of 1,631
     - 97.1 %

Line and branch coverage were above 90 %, but the target failed at that
commit because twelve failing tests left no data file and three cover points
were never hit. Failing tests now write their data, as described above. The
three points are reached by top-level tests written for them:

.. list-table::
   :header-rows: 1

   * - point
     - test
     - what reaches it
   * - ``drift_disable_seen``, ``track_mute_seen`` (``nrc_fe_ctrl``)
     - ``offtrack_mute``
     - a fade to 30 % for 6,000 bits stays off-track past the hold budget,
       so the flag is muted and the drift check disabled
   * - ``c_truncate`` (``nrc_framer``)
     - ``framer_clear``, ``framer_clear_sweep``
     - the framer is disabled in mid-frame, and the open frame is closed with
       a truncated beat

On a clone of commit ``0049a71`` in CI, ``make coverage`` measured 1,824 of
1,830 lines (99.7 %) and 1,625 of 1,663 branches (97.7 %), with all 19 cover
points hit and the data of the five failing simulations counted (``read_8x``,
``mode_change``, ``dropout_sync``, ``dropout_5000`` and ``cal_acquire``). The
target passed. The counts below are
those of commit ``8f557db``.

.. list-table:: Cover points
   :header-rows: 1

   * - module
     - point
     - hits
   * - ``nrc_posteq``
     - ``restore_seen``
     - 338
   * - ``nrc_fe_ctrl``
     - ``defect_seen``
     - 338
   * - ``nrc_fe_ctrl``
     - ``drift_disable_seen``
     - 0
   * - ``nrc_fe_ctrl``
     - ``track_mute_seen``
     - 0
   * - ``nrc_framer``
     - ``c_early_slip``, ``c_late_slip``
     - 2, 1
   * - ``nrc_framer``
     - ``c_excused_miss``
     - 17
   * - ``nrc_framer``
     - ``c_truncate``
     - 0
   * - ``nrc_outbuf``
     - ``c_mark``, ``c_boundary_drop``, ``c_full_stream``
     - 10, 1, 7,116
   * - ``nrc_preeq``
     - ``first_new_mode``, ``saturated_high``
     - 194, 1,495
   * - ``nrc_preeq_ctrl``
     - ``write_while_pending``, ``request_while_pending``,
       ``swap_with_mode_change``
     - 2,530, 422, 348
   * - ``nrc_nco``
     - ``c_strobe_at_zero``, ``c_negative_carry``
     - 77,750, 914

Fifteen of the 18 cover points were hit.

Gaps
----

The files with the lowest branch coverage, and what was not reached:

.. list-table::
   :header-rows: 1

   * - file
     - branches
     - not reached
   * - ``nrc_viterbi_best``
     - 4 of 6
     - one arm of each of the two validity checks in the best-metric compare
   * - ``nrc_qmon_hist``
     - 9 of 10
     - the saturated arm of the bin counter
   * - ``nrc_viterbi_acs``
     - 19 of 21
     - the failure arms of ``spread_ok`` and ``winners_ok``, which only the
       ``metric_spread`` and ``single_winner`` assertions call, so they run only
       when an assertion fires
   * - ``nrc_framer``
     - 181 of 198
     - a loss of sync after ``loss_limit`` unexcused misses and the later
       realignment from ``SYNC_LOST``, a frame emitted and popped in the same
       cycle with one beat queued, a zero ``loss_limit`` or ``sync_len``, and a
       truncated frame (``c_truncate``)
   * - ``nrc_preset_table``
     - 12 of 13
     - a write that is neither a coefficient nor the cutoff code
   * - ``nrc_fe_ctrl``
     - 84 of 90
     - a negative or above-255 dropout deviation, the off-track hold budget
       running out (``track_mute_seen``), drift disable
       (``drift_disable_seen``), a centre or drift window no wider than
       ``offtrack_hyst``, a zero ``drift_hold_limit``, and one arm of the
       steered centre window
   * - ``nrc_calseq``
     - 193 of 206
     - a swap that never completes during a sweep, and three arms of the sweep
       steps

Lines also not reached are the upper and lower clamps of the coefficient
accumulator and of the equalized sample in ``nrc_posteq``, the snapshot load
on ``disable_i`` in ``nrc_fe_loop``, and the upper clamps of the loop
accumulator and of the frequency step in ``nrc_timing``. ``summary.txt`` lists
every missed line and branch by number, and the annotated sources mark each one.
