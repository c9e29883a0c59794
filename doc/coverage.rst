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

``dv/coverage/report.py <build folder> --hits <point> ...`` merges nothing.
It lists, for each named cover point, every test run in that build folder
whose data holds a hit, with the count of that test, and names the suites and
tests that left no data there. It fails when no data file holds a named
point. The canceller table below was made with it.

A test that fails still writes its data. Every testbench is linked with
``dv/coverage/write_on_stop.cpp``, which replaces the Verilator library's
``vl_stop`` (``-DVL_USER_STOP``). A ``$fatal``, a ``$stop``, a failed
assertion or a watchdog then writes the coverage file before the simulation
exits with an error. The data of failing tests, known failures among them, is
counted, and the summary names those tests. The target fails when line or
branch coverage is under 90 %, when a cover point is never hit, or when a test
left no data file, which only a test stopped at its CPU-time limit or a
crash can do.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line as
``<rtl file>:<line>[-<line>] "<text of the first line>" <reason>``. The report
stops with an error when the first line no longer holds that text, so an
exclusion must be moved by hand when the RTL above it changes. The exclusions
fall into four groups.

* The default arms of three state machines whose states cannot reach them
  (``nrc_framer_grid``, ``nrc_calseq`` and ``nrc_timing``).
* Code that the design cannot reach. The clamp of ``amp_q`` in ``nrc_fe_ctrl``
  would need a difference of more than 2,047 between ``bit_q`` and 4 x
  ``centre``, which both stay between -1,024 and 1,016 because the trackers
  stay between the extremes of the 8-bit samples. The preset table never sees
  a write to an unmapped word, because the register bank answers such an
  access with PSLVERR and does not raise ``write_i``.
* The failure arms of ``spread_ok`` and ``winners_ok`` in ``nrc_viterbi_acs``,
  which only the ``metric_spread`` and ``single_winner`` assertions call, so
  they run only when an assertion fails.
* Arms that are taken but that Verilator 5.052 does not count. An ``if`` arm
  that ends in a ``return`` inside a function never increments its count, as a
  five-line test function shows. This hides the output clamp of
  ``eq_sample`` in ``nrc_posteq`` and the arms for pruned states of ``pick``
  in ``nrc_viterbi_best``. The counts of the arms after them show that both
  are taken (about 3.4 million times each for ``pick`` in the ``nrc_rdc1``
  top-level tests). ``detector/posteq_loop_rails`` drives the post-equalizer
  output to 127 and -128 and compares every sample with the loop model.

Results
-------

The figures below come from coverage builds of each testbench run with two
jobs, not from ``.ci/run``. The first row counts only the tests of the
earlier tree in a full run of every suite. For the other rows every suite
whose RTL or testbench changed after that run was run again in full, and the
data of ``detector``, ``nco_interp``, ``outbuf``, ``preeq`` and ``timing``
were kept from it.
``top/sync_lost_grid`` was run again in a second build after its checks were
corrected, and that run's data replaced the first.

.. list-table::
   :header-rows: 1

   * - tree and exclusions
     - lines
     - branches
   * - before the tests of the Gaps section, three exclusions
     - 1,967 of 1,970 (99.8 %)
     - 1,628 of 1,668 (97.6 %)
   * - with those tests, three exclusions
     - 1,967 of 1,969 (99.9 %)
     - 1,664 of 1,677 (99.2 %)
   * - with those tests and every exclusion above
     - 1,966 of 1,966 (100.0 %)
     - 1,657 of 1,661 (99.8 %)
   * - the design with the fade flag, from the test data of a ``.ci/run``
     - 2,018 of 2,018 (100.0 %)
     - 1,670 of 1,674 (99.8 %)
   * - release 1.0 with the canceller unit and its unit tests, from a ``.ci/run``
     - 2,217 of 2,224 (99.7 %)
     - 1,855 of 1,861 (99.7 %)

In the last row the two loops of ``nrc_posteq`` that write spare pair and octet sums have no
iteration at 11 taps, and ``nrc_xtc``, which only its unit testbench runs so far, misses five
lines and one branch.

The second and third rows include the registered preset table read of the
calibration sequencer, which changed the counts of ``nrc_calseq`` and
``nrc_preset_table``. All 20 cover points are hit. The point ``catch_up_seen``
of ``nrc_fe_ctrl``, added after these runs, is hit 11 times in ``make coverage`` at
4f2f936, by the ``level_drop`` tests of the top suite. The cover points that no earlier test reached are hit by these tests:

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
     - 226
   * - ``nrc_fe_ctrl``
     - ``defect_seen``, ``drift_disable_seen``, ``restart_seen``, ``track_mute_seen``
     - 226, 53, 11, 13
   * - ``nrc_framer_grid``
     - ``c_early_slip``, ``c_late_slip``, ``c_excused_miss``, ``c_later_better``
     - 3, 7, 55, 7
   * - ``nrc_framer_packer``
     - ``c_truncate``
     - 104
   * - ``nrc_outbuf``
     - ``c_mark``, ``c_boundary_drop``, ``c_full_stream``
     - 11, 1, 7,626
   * - ``nrc_preeq``
     - ``first_new_mode``, ``saturated_high``
     - 201, 2,603
   * - ``nrc_preeq_ctrl``
     - ``write_while_pending``, ``request_while_pending``,
       ``swap_with_mode_change``
     - 2,530, 422, 420
   * - ``nrc_nco``
     - ``c_strobe_at_zero``, ``c_negative_carry``
     - 144,647, 1,871

Canceller cover points
~~~~~~~~~~~~~~~~~~~~~~

Each rule of the document *Inter-track crosstalk canceller* has a cover point
in the assertion section of ``nrc_xtc``, and the calibration sequencer's
ownership has one at the APB port of ``nrc_rdc4``. A point inside the
neighbour loop is counted once, over both neighbours and every beam. The table
names the tests whose data holds at least one hit of each point, as listed by
``report.py build/cov --hits`` on one coverage build of ``dv/top4`` and one of
``dv/unit/xtc``, each test on its suite seed and two at a time. Top-level
tests are named without ``top4/`` and unit tests without ``xtc/``. A unit test
that appears in ``tests.txt`` with several argument sets counts as hit when
any of its runs hits.

Every line of ``dv/top4/tests.txt`` (62 tests) and of ``dv/unit/xtc``
(43 runs) was run for the table. The five runs each of ``dv/unit/xtc_taps3``
and ``dv/unit/xtc_taps7`` hit every point of ``nrc_xtc`` as well and are not
listed. The data of a failing test counts up to where it stopped. In this tree
29 of the top-level tests fail: every ``hf_*`` and ``xtalk_acq_*`` test, every
``cal_*`` test but ``cal_sweep``, ``xtc_calibrate``, ``xtc_converge`` and
``lock_loss_step4_seed2``. The tests that run the calibration sequencer,
``xtc_calibrate`` among them, fail their bit-true replay, which does not yet
model the head frequency aiding that the calibration run now switches on, or
see the sequencer fail beams. ``xtc_converge`` stopped at the
assertion ``a_wait_below_entry`` of beam 3 near cycle 39,100.
``hf_rate_step_1`` and ``hf_rate_step_2`` stopped before the beams started,
because their channel cases place a timing event outside the channel, and the
other ``hf_*`` tests report ``HF_FREQ`` and ``HF_SHARED`` reads that the
testbench takes as not sign-extended. ``lock_loss_step4_seed2`` left four
unerased errors on beam 1 after the frequency step.

.. list-table::
   :header-rows: 1
   :widths: 20 28 30 22

   * - point
     - rule and event
     - top-level tests that hit it
     - unit tests that hit it
   * - ``c_adapt``
     - a tap update with a nonzero term, subtraction and adaptation on and a
       qualified neighbour
     - ``xtalk_acq_4x_minus2_26db``, every ``xtc_*`` test but ``xtc_regs4``
       and ``xtc_converge``, every ``lock_loss*`` test, ``audit_swap_write``,
       ``audit_clear_edges``, ``hf_dropout_one``, ``hf_dropout_all``,
       ``hf_cold_dropout``, ``hf_enable_load``, ``hf_lock_loss_jump``,
       ``hf_lock_loss_step_seed2``, ``hf_regs``
     - every run but ``absent``, ``subtract_off``, ``clear_write``,
       ``filter`` and the ``model`` runs with ``subtract`` or ``adapt`` clear
   * - ``c_subtract_off_blocks_update``
     - a qualified update with ``adapt`` set and ``subtract`` clear, not
       applied
     - ``xtc_subtract_on``
     - ``subtract_off``, ``clear_write``, ``model +subtract=0 +adapt=1``,
       ``model +ctrl_toggles=40``
   * - ``c_unqualified_blocks_update``
     - an update with both enables set and no hold, not applied because a
       sample of the window is absent, carries the neighbour's defect or was
       taken while it was unlocked
     - every ``cal_*`` test but ``cal_ownership`` and ``cal_abort``, every
       ``xtalk_acq_*`` test, every ``xtc_*`` test but ``xtc_regs4``, every
       ``lock_loss*`` test, ``audit_swap_write``, ``audit_clear_edges``,
       every ``hf_*`` test but ``hf_rate_step_1`` and ``hf_rate_step_2``
     - every run but ``subtract_off``, ``clear_write``, ``filter`` and the
       ``model`` runs with ``subtract`` or ``adapt`` clear
   * - ``c_hold_blocks_update``
     - a qualified update during a defect or settling hold of the beam, not
       applied
     - ``cal_reset_bus``, ``xtalk_acq_4x_minus2_26db``, every ``xtc_*`` test
       but ``xtc_regs4`` and ``xtc_converge``, every ``lock_loss*`` test,
       ``audit_swap_write``, ``audit_clear_edges``, ``hf_dropout_all``,
       ``hf_cold_dropout``, ``hf_enable_load``, ``hf_lock_loss_jump``,
       ``hf_lock_loss_step_seed2``
     - ``restore`` and the three ``model`` runs with ``+holds=1``
   * - ``c_restore_taps``
     - the rising edge of a defect hold with a nonzero tap
     - ``xtalk_acq_4x_minus2_26db``, every ``xtc_*`` test but
       ``xtc_converge``, every ``lock_loss*`` test, every ``audit_*`` test
       but ``audit_cal_writes``, ``hf_dropout_all``, ``hf_cold_dropout``,
       ``hf_enable_load``, ``hf_lock_loss_jump``, ``hf_lock_loss_step_seed2``
     - ``restore`` and the three ``model`` runs with ``+holds=1``
   * - ``c_swap_clears_taps``
     - a neighbour's settling hold while a tap is nonzero
     - ``xtc_neighbour_swap``, ``xtc_calibrate``, ``xtc_neighbour_mode``,
       every ``audit_*`` test but ``audit_cal_writes``
     - ``clear_write``, ``neighbours`` and the four ``model`` runs with
       ``+toggles=1``
   * - ``c_settle_ends``
     - the end of a neighbour's settling hold
     - ``regs4``, ``cal_ownership``, ``cal_sweep``, ``cal_abort``,
       ``reset_values4``, every ``xtalk_acq_*`` test, every ``xtc_*`` test
       but ``xtc_regs4``, every ``audit_*`` test but ``audit_cal_writes``,
       ``hf_dropout_one``, ``hf_dropout_all``, ``hf_cold_dropout``,
       ``hf_enable_load``, ``hf_pull_in_events``, ``hf_regs``,
       ``hf_reset_core``, ``hf_reset_bus``
     - ``clear_write``, ``neighbours`` and the four ``model`` runs with
       ``+toggles=1``
   * - ``c_flush_keeps_taps``
     - a flush of the beam while a tap is nonzero
     - ``xtc_regs4``, ``xtc_neighbour_enable``, ``xtc_neighbour_mode``,
       ``audit_cal_writes``
     - ``flush`` and the six ``model`` runs with ``+flushes`` or
       ``+own_toggles``
   * - ``c_neighbour_stopped``
     - a neighbour whose reference was present stops running (disabled or
       flushed)
     - ``regs4``, ``beam_enable4``, ``cal_ownership``, ``cal_sweep``,
       ``cal_abort``, ``settings_held4``, ``stress_beams4``,
       ``xtc_neighbour_enable``, ``xtc_neighbour_mode``,
       ``hf_pull_in_events``
     - ``neighbours`` and the four ``model`` runs with ``+toggles=1``
   * - ``c_neighbour_other_mode``
     - a neighbour whose reference was present runs in the other mode
     - ``regs4``, ``xtc_neighbour_mode``, ``hf_pull_in_events``
     - ``neighbours`` and the four ``model`` runs with ``+toggles=1``
   * - ``c_reference_cleared``
     - an input strobe that clears the reference line and window of a
       neighbour whose reference was present
     - ``regs4``, ``beam_enable4``, ``cal_ownership``, ``cal_sweep``,
       ``cal_abort``, ``settings_held4``, ``stress_beams4``,
       ``xtc_neighbour_enable``, ``xtc_neighbour_mode``,
       ``hf_pull_in_events``
     - ``neighbours`` and the four ``model`` runs with ``+toggles=1``
   * - ``c_write_meets_update``
     - a tap write at an edge at which an update of the same neighbour is
       applied
     - ``xtc_tap_write``, ``xtc_own_dropout``
     - ``collide`` and the four ``model`` runs with ``+writes``
   * - ``c_write_meets_clear``
     - a tap write during the neighbour's settling hold
     - ``audit_swap_write``, ``audit_clear_edges``
     - ``clear_write`` and the ``model`` run with ``+toggles=1`` and
       ``+writes=100``
   * - ``c_xtc_ctrl_owned``
     - a write of ``XTC_CTRL`` in a beam window that ends with PSLVERR while
       the core is out of reset (``nrc_rdc4``)
     - ``xtc_regs4``, ``xtc_calibrate``, ``audit_cal_writes``
     - none, the point is in ``nrc_rdc4``

``xtc_neighbour_enable`` and ``xtc_neighbour_mode`` reach
``c_neighbour_stopped`` and ``c_reference_cleared``. A mode change takes effect
with a swap and flushes the datapath of the swapped beam for one cycle, after
which it runs in the other mode while the reference of its last strobe is still
present, so ``xtc_neighbour_mode`` also reaches ``c_neighbour_other_mode``.
``xtc_neighbour_dropout`` keeps the reference present, as a neighbour's defect
requires, and reaches ``c_unqualified_blocks_update`` instead.
``audit_swap_write`` writes taps inside a swap's clear, and
``audit_clear_edges`` places writes in the first and the last cycle of a clear
and in the cycle after it, and checks each written tap in the next cycle. With
these points and the eight of ``nrc_head_freq`` ``make coverage`` counts 42 cover
points.

Gaps
----

The table lists every line and branch that ``make coverage`` reported as
missed on the tree before the tests below were added, and how each is now
handled.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - file and condition
     - cause
     - handling
   * - ``nrc_posteq``, ``leak_shift`` of 0
     - no test set it
     - ``detector/posteq_loop_rails`` (``mu_shift`` 0, ``leak_shift`` 0), which
       also drives the coefficients to both limits of the update clamp
   * - ``nrc_posteq``, the output clamp of ``eq_sample``
     - taken, but not counted by Verilator
     - excluded, checked by ``detector/posteq_loop_rails``
   * - ``nrc_viterbi_best``, the arms of ``pick`` for a pruned state
     - taken, but not counted by Verilator
     - excluded
   * - ``nrc_viterbi_acs``, the failure arms of ``spread_ok`` and
       ``winners_ok``
     - run only when an assertion fails
     - excluded
   * - ``nrc_fe_ctrl``, the clamp of ``amp_q`` at 2,047
     - cannot be reached
     - excluded
   * - ``nrc_fe_ctrl``, clear levels of the dropout, centre and drift flags
       with the hysteresis at or above the threshold or window, and
       ``drift_hold_limit`` of 0
     - no test wrote such fields
     - ``top/clear_levels``
   * - ``nrc_framer``, ``loss_limit`` of 0
     - no test wrote it
     - ``top/sync_lost_grid``
   * - ``nrc_framer_packer``, a beat sent while two wait in the output queue
       and another is released
     - a second short beat must arrive while a short beat already waits behind
       a full one, and a third exactly at the next release. After a short beat
       the next full beat is at least 16 cycles away, and nothing follows a
       clear, so no such sequence was found
     - not covered and not excluded, because the argument is not a proof,
       listed in the known issues
   * - ``nrc_calseq``, a swap wait that times out in a sweep or a restore
     - the pre-equalizer always finished its swap within the limit
     - ``calseq/swap_timeout``, ``calseq/restore_timeout``,
       ``calseq/sweep_edges``
   * - ``nrc_calseq``, a register swap still pending when a sweep reaches its
       first load, and a measured last point (number 127)
     - no test started a sweep behind a pending swap or swept point 127
     - ``calseq/sweep_edges``
   * - ``nrc_preset_table``, a write to an unmapped word
     - cannot be reached
     - excluded
   * - ``nrc_qmon_hist``, ``nrc_qmon_pattern``, the saturation of bins and
       counts
     - 2^24 samples and 2^32 bits are out of reach of a simulation
     - ``qmon/saturate``, from values preloaded after the clear
