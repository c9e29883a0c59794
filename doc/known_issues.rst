Known issues
============

This list holds every test that fails, every target that is missed or not yet measured, every
feature of the first release that is not built, and every weakness found by a review, a probe or
a test. Failing tests stay in the suite and are named with their reason in
``dv/known_failures.txt``, so ``make test`` reports them as known failures and does not count
them as new ones. A known failure never hides a test that has passed before.

Failing tests
-------------

The tests below fail on the current design. Their reasons are given in full in
``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top/read_8x``
     - The bit-true replay differs from the RTL at the end of the channel, where defect_o rises
       and falls 2 cycles later in the RTL than in the model (cycles 32,467 to 32,484) and the
       restored gain and offset codes come 2 cycles later; every beat and every other check of
       the test agree.
   * - ``top/mode_change``
     - The bit-true replay differs from the RTL in one LLR magnitude (beat 593, model 28, RTL
       29); mode and 8x frame checks pass.
   * - ``top/dropout_sync``
     - The bit-true replay differs from the RTL in defect_o for 4 cycles from cycle 7,759 (RTL 1,
       model 0), in the gain code for 2 cycles from cycle 7,887 and in one channel bit (beat 201,
       bit 13); excused miss, grid and recovery checks pass.
   * - ``top/dropout_5000``
     - The receiver loses one bit after the 5,000-bit dropout: the frame on the mark at
       transmitted bit 9,004 (just after the dropout) holds 511 received bits and the next mark,
       at bit 9,516, is accepted one bit early with the slip flag, which the recovery check
       counts; the bit-true compare passes. The first-match framer used to place the frame at
       9,004 one bit early on a mark position with 3 mismatches against 1, which hid the slip
       inside the frames the test does not align.
   * - ``model/test_slow_fade_to_40_percent_flags_offtrack_at_8x``
     - At 8x and SNR 26 dB the peak trackers pick up more noise peaks per bit, so the smoothed
       off-track level of a fade to 40 % reads about 329 (4x: 312) and stays above the default
       set level 320; the fade is not flagged with the default offtrack_thr, and at SNR 20 dB it
       is not flagged at 4x either.
   * - ``top4/cal_acquire``
     - With the default step limits the gain step (192 bits) or the offset step (128 bits) times
       out on some beams at +-2 % offset, so the run ends with fail and those beams marked failed
       in step 1 or 2, and a front-end lock bit can still be low after the run (the runner's seed
       and seeds 2 and 3 all show it); every beam still reaches sync lock and its first frame
       within 3,000 bits.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - accuracy, within 0.3 dB of the floating-point model at BER 1e-3
     - Met in ``make accuracy``: the bit-true chain crosses 1e-3 at 16.9 dB and the
       floating-point receiver at 17.3 dB. The floating-point receiver loses whole blocks to its
       own slips near 17 dB, which flatters the comparison, and above 18 dB the bit-true chain
       makes more errors (1.3e-4 against 7.3e-5 at 19 dB). The figure comes from the bit-true
       model, which matches the RTL on the replayed top-level traces, not from an RTL run over
       2e5 bits.
   * - dropout recovery, 95 % of 200 seeded dropouts within 100 bits with no slip
     - Not measured. CI runs ``top/dropout_campaign`` with 2 dropouts, which both recover. The
       200-dropout run is ``dropout_campaign +dropouts=200`` of the top-level testbench and has
       not been run. ``top/dropout_5000`` shows a one-bit slip after a 5,000-bit dropout, so the
       frequency coast of the timing loop is not good enough for every long dropout.
   * - acquisition, lock and first sync within 3,000 bits from a +-2 % offset
     - The first frame is found within 3,000 bits in ``top/acq_plus2``, ``top/acq_minus2`` and
       ``top4/cal_acquire``. The calibration sequencer's gain and offset steps still time out on
       some beams with the default limits (``top4/cal_acquire`` fails).
   * - 600 MHz on ASAP7
     - Met after synthesis only (``make synth``, slow corner, no placement, worst slack
       +365 ps). Place and route (``make pnr``) and the gate-level check are not built, so
       neither routed timing nor hold has been measured.
   * - coverage, 90 % of lines and branches
     - ``make coverage`` reached 99.0 % of lines and 97.1 % of branches at commit 8f557db, but
       the target fails while any test fails, because a failing Verilator test writes no
       coverage file. Three cover points were never hit (``drift_disable_seen`` and
       ``track_mute_seen`` in ``nrc_fe_ctrl``, ``c_truncate`` in ``nrc_framer``). The target is
       not yet part of CI.
   * - formal proofs
     - ``apb_progress`` ends undecided, so ``make formal`` fails. ``apb_reset`` is bounded at 44
       steps, short of the 49 steps at which a core reset between two executions first appears,
       so the reset-epoch rule is not shown formally. ``viterbi_spread`` is bounded at 12 cycles
       on the RTL (the bound itself is proved unbounded on a reference ACS). The target is not
       yet part of CI.
   * - mutants
     - The 18 rows whose catching tests are top-level tests have not been run. ``make mutants``
       runs the rows of the units with their own testbenches.
   * - cell count
     - ``nrc_rdc1`` synthesizes to about 254,000 cells (``make synth``), against the plan's
       estimate of about 60,000 per beam. The soft-output path memory (about 68,000 cells) and the LMS
       post-equalizer (about 48,000) dominate. Place and route of ``nrc_rdc4`` can only be run
       unit by unit.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - place and route, gate-level check
     - ``make pnr`` and the gate-level run of the synthesized netlist in Icarus are not built.
   * - coverage, formal and mutants of the top-level units in CI
     - The targets exist and run outside CI. They join CI once they pass.

Review cases without an RTL test
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - state
   * - DR-17, coast after an early dropout
     - The restart of the frequency average at lock is specified and built, but no test runs a
       dropout soon after lock at +-2 % offset.
   * - DR-18, realignment after sync loss
     - Checked on the bit-true model only. No top-level test loses sync and realigns outside the
       window.
   * - DR-16, level change after lock
     - Checked on the bit-true model, which matches the RTL on the replayed top-level traces,
       but no top-level test steps the level by 6 dB.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - off-track at 8x or low SNR
     - The peak trackers pick up noise peaks, so a fade to 40 % at 8x (SNR 26 dB), or at 4x
       with SNR 20 dB, reads above the default off-track level and is not flagged. Firmware has
       to raise ``offtrack_thr`` for those cases.
   * - absolute front-end thresholds
     - The defect thresholds assume a signal that locks near gain code 128 with the default
       envelope target.
   * - post-equalizer snapshot period
     - The LMS snapshot is refreshed every 128 cycles, so the dropout detection bound must stay
       below it. This limits ``dropout_win_shift`` to 3 at 4x and 2 at 8x.
   * - frequency lock on noise
     - With the default phase detector threshold, a noise-only input can still qualify crossings
       and declare frequency lock (seen once in 3,000 bits).
   * - settings that need a flush
     - A TARGET or SOVA write under traffic gives undefined bits for up to L strobes, and
       framer settings changed mid-frame are undefined. Firmware must change them with the beam
       disabled.
   * - calibration abort
     - An abort restores every owned register field but not the pre-equalizer banks or cutoff
       code, which keep the last completed swap.
   * - timing of new shared units
     - The quality monitor's pattern checker chains two 12-bit position steps per cycle and has
       not been timed by synthesis on its own.
