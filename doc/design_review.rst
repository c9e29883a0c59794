Design review
=============

The plan was reviewed before design work by reviewers who had taken no part in it and who worked
from the requirements and the plan alone. Each finding below was shown with a concrete failing
case, and the plan was changed before the RTL was written. A second review of the plan added
DR-15 to DR-20, and reviews of the RTL added DR-21 to DR-32. The crosstalk canceller of the later
work was reviewed in the same way (XTC-01 to XTC-05), and so were the timing loop's lock tests
under crosstalk (XTC-06 to XTC-08) and the head frequency of ``nrc_rdc4`` (HF-01 to HF-05). The last column names the test or run that covers the case, and its state in the
current release is given in the known-issues list where the test is missing or failing.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-01
     - Phase and frequency corrections reached the NCO only through the period at a strobe. A
       correction ready late waits for the next strobe, so the loop latency reached 13 cycles at
       4x and 15 at 8x. A proportional term kept in the period also repeated at every strobe, so
       the phase gain depended on the run length.
     - high
     - The proportional correction is added once into the NCO remainder in the cycle it
       arrives. Frequency stays in the period, and one clamp covers both.
     - ``top/timing_latency_4x``, ``top/timing_latency_8x`` and their +-2 % variants (two
       instances, one perturbed sample, every strobe alignment)
   * - DR-02
     - The radix-4 ACS put a metric add and a compare in one cycle, about 2.0 ns of carry chains
       against 1.667 ns, and extra stages would break the two-cycle recursion.
     - high
     - Each compare is the sign of (PM_i - PM_j) + (BM_i - BM_j), with branch-metric
       differences formed in the feed-forward pipeline. A compare is one carry-save level and
       one carry chain, and the select follows in the second cycle.
     - ``detector`` unit tests against the reference model; ``make synth`` timing of the ACS
       (post-synthesis, slow corner)
   * - DR-03
     - The metric width rule bounded only the metric spread. Candidates add a radix-4 branch
       metric, so a width that met the rule could still flip a compare.
     - medium
     - The width W satisfies (largest spread) + (largest radix-4 branch metric) < 2^(W-1),
       with branch metrics scaled and clipped. The detector document derives the bound.
     - spread assertion in ``nrc_viterbi_acs`` run in every detector and top-level test;
       ``make formal`` proofs ``viterbi_bound`` and ``viterbi_spread``
   * - DR-04
     - The output re-serializer was sized for the nominal strobe rate. At one strobe per cycle
       a fixed pipeline of F cycles holds F strobes, so a strobe could find no bit ready.
     - medium
     - L = D + F + 1 strobes, sized for one strobe per cycle, at most 96.
     - ``detector/burst_latency``, ``top/detect_latency_4x``, ``top/detect_latency_8x``; the
       ``detect_latency`` proof of ``make formal``
   * - DR-05
     - With 2,048-bit frames and a random start the first sync can come 2,080 bits after lock,
       which leaves about 820 bits for acquisition. A serial gain, offset, frequency, phase and
       LMS sequence takes longer.
     - high
     - Frequency detection runs alongside gain and offset, and sync search starts at phase lock
       without waiting for LMS. The per-step budget sums to at most 820 bits.
     - ``top/acq_plus2``, ``top/acq_minus2``, ``top4/cal_acquire`` (the step limits add up
       over the steps), ``top/noise_acq_*`` (pull-in after noise), ``make acquire``, and the
       bit-true model's ``test_timing_locks_within_the_acquisition_budget`` (run with
       ``pytest --long``)
   * - DR-06
     - The gain and offset loops steer the samples used to find defects, so a slow fade is
       cancelled by the gain loop and never flagged. On a soft dropout onset the gain climbs
       during the detection delay and resumes too high.
     - high
     - Defects are judged on the input-referred amplitude (envelope in dB plus the gain code).
       Code drift from a slow average also flags off-track. Gain, offset, LMS and frequency
       return to a snapshot taken before the defect began.
     - ``model/test_slow_fade_to_40_percent_flags_offtrack_at_8x`` and the 4x fade test of
       ``dv/model/tests/test_fe_ctrl.py``, ``top/fade_8x``, ``top/dropout_campaign``,
       ``top/dropout_5000``, ``top/dropout_lock``, ``top/level_step``
   * - DR-07
     - Coasting through 5,000 bits with no slip needs a frequency error below about 4e-5, and
       the integrator's instantaneous value is noisier than that.
     - high
     - The loop coasts on a frequency measured from its own strobes, the whole NCO phase
       advance over up to 2^13 strobes less the nominal period, which the proportional path
       does not bias. The estimate used at the start of a hold is at least 64 strobes old, and
       the timing hold lasts 16 bits longer than the defect flag.
     - ``top/dropout_5000``, ``top/dropout_lock``, ``top/dropout_campaign``, ``make campaign``
   * - DR-08
     - The flywheel counted every miss. A 5,000-bit dropout at 512-bit frames lost sync, and
       frames vanished from the stream with no flag.
     - high
     - Misses whose window overlaps a defect span do not count. After sync loss the stream goes
       on at the flywheel grid with frames flagged unsynchronized, and realigns on the next
       sync found.
     - ``top/dropout_5000`` (512-bit frames), ``top/dropout_loss_limit``, ``top/dropout_mark_end``
   * - DR-09
     - A sync found late in its window was seen after beats of the next frame had been packed,
       and the length of the frame after a late slip was undefined.
     - medium
     - The framer holds the bits in a constant look-ahead delay of at least the sync length
       plus the window. Every frame keeps its programmed length: an early slip is padded with
       erased bits and a late slip drops and counts the surplus.
     - ``top/slip_early``, ``top/slip_late``, ``top/dropout_sync``, ``top/sync_loss``
   * - DR-10
     - On output FIFO overflow the rest of the frame was dropped but its last stored beat had no
       ``tlast``, so a consumer splitting on ``tlast`` saw an over-long packet.
     - medium
     - The last written entry of the cut frame gets ``tlast`` and the truncated flag, and the
       next written beat is a frame start with the overflow flag.
     - ``outbuf/overflow``, ``outbuf/overflow_repeat``, ``top/overflow``
   * - DR-11
     - The cutoff code and the coefficients switched together, but the new cutoff reaches the
       samples only after the AFE and ADC delay, so new coefficients equalized old-cutoff
       samples for 10 to 15 bits.
     - medium
     - The code goes out first and the coefficients swap when a programmable AFE-latency
       counter expires. Timing and LMS hold for a settling span. A mode change takes effect
       with a swap.
     - ``preeq/swap_cutoff``, ``preeq/swap_traffic``, ``preeq/mode_change``,
       ``top/swap_traffic``, ``top/swap_cutoff``, ``top/mode_change``, and
       ``top/bank_swap_4x``, ``top/bank_swap_8x`` and ``top/mode_pending``, which swap
       between two different banks so that the first sample of the new bank is seen
   * - DR-12
     - Calibration ownership left out the swap, the active bank and the preset table, so a
       firmware swap during a sweep could attribute one preset's jitter to another.
     - medium
     - The sequencer owns loop enables, cutoff codes, shadow banks, swap, preset table, mode,
       beam enables and monitor selector while it runs. APB writes to them get PSLVERR.
       Load and swap is one step, and an abort bit is always writable.
     - ``top4/cal_ownership``, ``top4/cal_abort``, ``calseq/abort_restore``, ``apb/owned_*``
   * - DR-13
     - Sequencer waits had no timeout, so a beam off track during a measurement stalled the
       sweep while it owned the fields above. A jitter read could belong to the previous point.
     - high
     - Every wait has a timeout and a failure status. The quality monitor restarts on clear or
       selector change, raises done and marks a window touched by a defect invalid.
     - ``top4/cal_sweep`` (a dropout in one window and a beam that never locks), ``calseq``
       unit tests
   * - DR-14
     - A core reset shorter than one bus clock cleared the acknowledge before the bus side saw
       it, and the core then executed the same write again.
     - medium
     - The core leaves reset with a reset-epoch flag and rejects, with PSLVERR and no effect,
       every request it sees while the flag is set. It takes no request until it has seen the
       request low. A core-in-reset level ends a pending access with PSLVERR, and the response
       flops are not cleared by a core reset, so an acknowledge already in flight keeps its
       data. The fix first planned, in which the bus side aborts on the flag, was found to report
       PSLVERR for a write that had taken effect.
     - ``apb/short_core_reset_*``, ``apb/core_reset_*``, ``apb/long_core_reset_*``,
       ``apb/first_access_*``, ``top/reset_core_short``
   * - DR-15
     - A negative phase correction added while the remainder is just above the lane count takes
       it below zero. The strobe due in the word just passed is lost, and the wrapped remainder
       loses the next one too.
     - high
     - A negative correction is limited so that the remainder stays at or above zero, and the
       unused part is added in the next cycle together with the period.
     - ``nco_interp/neg_corr_*``, ``nco_interp/large_corr_*``, the ``nco`` proof of ``make
       formal``
   * - DR-16
     - A real level change after lock moves the gain code away from its slow average, so the
       code-drift test flags off-track, restores an older code and holds the loop. Recovery may
       repeat or never end, and start-up from a distant code fails the same way.
     - high
     - The centre and code-drift tests run only after gain and offset lock. The off-track
       amplitude test judges a smoothed input-referred level, so noise cannot toggle it. Every
       hold that these tests cause counts against one budget, after which they are disabled,
       gain and offset reacquire, averages and snapshots are reseeded and the event is
       reported.
     - ``top/level_step``, ``top/late_signal_init`` (start from distant codes),
       ``model/test_no_repeated_holds_after_a_6db_level_drop``, bounded-hold and fade tests
       in ``dv/model/tests/test_fe_ctrl.py``
   * - DR-17
     - A dropout soon after lock coasts on a frequency average that has not settled. At 2%
       offset an average started at nominal is still wrong by over 1% 3,000 bits after lock.
     - high
     - At every lock the strobe-based estimate restarts. Its span starts at 64 strobes and
       doubles up to 2^13, and before the first span ends the frequency register at the lock
       is the coast value.
     - ``top/dropout_lock`` (1,000-bit dropout at bit 4,000 after locking from +2 %)
   * - DR-18
     - Realignment after sync loss could need up to a frame of fill beats, whose bits arrive
       faster than the output buffer's rate assumption allows and overrun the delay line.
     - medium
     - On realignment outside the normal window only the current beat is padded, and the open
       frame ends there with ``tlast`` and the truncated flag.
     - ``top/sync_loss``, ``model/test_flywheel_loss_and_realign``
   * - DR-19
     - A bus reset during a write clears the bus-side payload while the request is still in the
       core's synchronizer, so the core could capture cleared bits and write a register that
       software never addressed.
     - medium
     - The payload is held in flops that the bus reset does not clear, unchanged until the core
       is idle. After a bus reset no new request is raised until the core has confirmed idle.
     - ``apb/bus_reset_write_*``, ``apb/bus_reset_*``
   * - DR-20
     - An overflow whose first dropped beat is a frame start marked the preceding complete frame
       as truncated.
     - medium
     - The last written entry gets ``tlast`` and the truncated flag only when the dropped beat
       belongs to the same frame.
     - ``outbuf/boundary_overflow``
   * - DR-21
     - A write of the target, soft-output or framer settings while a beam runs gave undefined
       bits for up to a detection latency, or an undefined frame, which an integrator cannot
       verify.
     - medium
     - Those registers are held while any beam is enabled or the calibration sequencer runs.
       A write then ends with PSLVERR and changes nothing.
     - ``top/settings_held``, ``top4/settings_held4``, ``apb/held_*``
   * - DR-22
     - A calibration abort in mid-sweep restored the owned register fields but left the swept
       beam on the bank and cutoff code of the last sweep point.
     - medium
     - The sequencer saves the swept beam's active bank and cutoff code before its first load
       and restores them by one more load and swap on an abort.
     - ``top4/cal_abort``, ``calseq/abort_restore``
   * - DR-23
     - Frequency lock could be declared on a noise-only input, because one window whose
       residual sum passed through zero was enough.
     - medium
     - Lock needs the mean test, a clean closing window and three clean windows of the four
       before it, a clean window having a bounded crossing density and at most half of its
       residuals off the bit grid.
     - ``model/test_frequency_lock_needs_three_of_four_clean_windows`` (the rule, on the
       bit-true model), ``top/noise_only`` and ``top/noise_only_8x`` (44,000 bits of noise 10 dB below
       the nominal signal, beam unheld, no frequency or phase lock, no sync and no beat)
   * - DR-24
     - The peak trackers follow noise peaks, so a fade to 40 % at 8x or at 20 dB read above the
       off-track level and was not flagged.
     - high
     - Defects are judged on a bit-averaged mean magnitude about the tracked centre, in dB and
       input-referred. A dropout is a fall below the smoothed level, and the gain drift test
       is judged net of the smoothed level.
     - ``model/test_slow_fade_to_40_percent_flags_offtrack_at_8x``, ``top/fade_8x``,
       ``top/level_step``, ``top/dropout_campaign``
   * - DR-25
     - On a flush the NCO kept the loop's old period, so after a mode change the strobes came
       one interpolation step early and one LLR differed from the specification.
     - medium
     - The period returns to 4.0 samples on a flush.
     - ``top/mode_change``, ``nco_interp`` unit tests, the ``nco`` proof of ``make formal``
   * - DR-26
     - A fade to 40 % at 8x was held only up to the off-track budget. The loops then acquired
       again on the weak signal, and two frames of that span left the block with 224 and 155
       bit errors and nonzero LLRs, a burst that the ECC cannot correct without erasures.
     - high
     - A reacquisition flag is set by a release at the hold budget or a loss of phase lock and
       cleared when every enabled loop is locked again. Strobes taken while it is set are
       erased like defect strobes, with the same guards.
     - ``top/fade_8x``, ``top/fade_4x``, ``model/test_reacquire``
   * - DR-27
     - Bit errors and error events against the test pattern were checked only in the unit
       testbench, because the channel model could not write the pattern, so a fault between
       the beams' streams and the monitor would pass every top-level test.
     - medium
     - The channel model writes the format's test pattern with planted flips, and top-level
       tests of both builds compare the monitor's counts, jitter and histogram with the stream
       and the bit-true model. The monitor's register reset values are specified.
     - ``top/qmon_pattern``, ``top/qmon_pattern_8x``, ``top/qmon_defect``,
       ``top/qmon_pattern_run2``, ``top4/qmon4``, ``top/reset_values``, ``top4/reset_values4``
   * - DR-28
     - The no-signal set and clear levels were constants sized on the model channel, so a
       channel of another amplitude could be held as silence, or a dropout taken for silence,
       with no way to correct it from firmware.
     - medium
     - The levels are fields of ``FE_QUIET`` with the former values at reset, held while a beam
       runs like the other held settings.
     - ``top/quiet_weak``, ``top/quiet_low``, ``top4/settings_held4``, ``regmap`` unit test
   * - DR-29
     - Every built beam was enabled after reset, so the channel ran on whatever the ADC gave,
       and a write of a held setting right after reset ended with PSLVERR.
     - medium
     - ``CTRL.beam_en`` resets to 0. A beam stays flushed until firmware enables it.
     - ``top/idle_after_reset``, ``top4/idle_after_reset4``, ``top4/cal_idle_start``
   * - DR-30
     - In a slow fade at 20 dB, and at 4x on other channel seeds, the faded signal left bursts
       of unerased errors while every loop was still locked, before any defect or
       reacquisition span began.
     - high
     - A fade flag in each beam is set while the gain code stands ``SOVA.fade_rise`` codes above
       a slow baseline taken on the good signal and the short average of the LMS error
       magnitude reaches ``SOVA.fade_level``. Strobes taken while it is set are erased as in a
       reacquisition span.
     - ``top/fade_slow_20db``, ``top/fade_seeds_4x``, ``top/fade_seeds_8x``,
       ``top/fade_slow_minus2``, ``top/fade_edge_20db``, ``top/fade_slow_plus2`` and
       ``top/fade_8x_20db``, ``top/fade_slow_20db_8x``,
       ``model/test_fade``
   * - DR-31
     - The calibration sequencer document gave the loop enables of the masked beams as both
       off and on during the flush. The design turned them off and the bit-true model kept the
       gain loop on, so a start on a beam reading away from its initial gain code put the
       code on the port one cycle apart in the two.
     - low
     - Every loop is off in the flush, in the document and in the model.
     - ``top/stress_regs``, ``model/test_calseq``
   * - DR-32
     - The post-equalizer pads each level of its adder tree to an even count, and the spare
       entries were assigned only under reset. The Yosys front end ties a register that only
       its reset assigns to x, and synthesis then removed every sum that read one, so the
       ``nrc_rdc1`` netlist lost post-equalizer taps 8 to 10 (and the three-tap layout its
       last tap). Once those taps adapted away from zero the equalized samples were off by
       one step, which showed as LLRs off by 1 to 4 in ``top/read_4x`` on the netlist. Every
       simulator holds such a register at its reset value, so no RTL test could see it.
     - high
     - The spare entries are written with zero on every clock. ``make elab`` writes the
       elaborated design of each build and fails on any signal tied to x.
     - ``make elab``, ``make gate``
   * - XTC-01
     - The post-equalizer and the canceller both updated from e = z - target with the same
       sign. Because z rises with a post-equalizer tap and falls with a canceller tap, one of
       them climbed the error, and a dominant post-equalizer tap grew e-fold about every 1,000
       strobes at 2^-mu x^2 = 2^-10.
     - high
     - One convention for both: e = z - target, w -= 2^-mu e x and c += 2^-mu_x e r, so both
       descend the same mean square error.
     - ``model/test_xtc_core`` (sign of both updates, both loops learning from zero on four
       tracks), ``top4/xtc_converge`` (fails, see the known issues)
   * - XTC-02
     - With a main delay of 8 strobes and five centred taps, a skew of +8 bits needed a
       reference 10 strobes ahead when only 8 were certain to exist, so skews of +7 and +8
       could not be set.
     - medium
     - Main delay S = 8 + (T - 1)/2 strobes, both streams indexed by the beam's strobe count,
       detection latency 82 strobes at T = 5.
     - ``top4/xtc_skew`` (fields of -8, 0 and +8 with fractional channel skews), ``xtc`` unit
       tests, ``top4/regs4`` (``BUILD.detect_latency`` 82). The reference line also takes up
       the 5 strobes of the post-equalizer's centre tap, so a field of 0 means no skew.
   * - XTC-03
     - Adapt set with subtract clear: the error no longer depends on the taps, each strobe
       adds a constant, and only leakage stops them.
     - medium
     - A neighbour's taps adapt only while subtraction is on and the neighbour is active. The
       calibration sequencer sets both together.
     - ``top4/xtc_subtract_on``, ``xtc`` unit tests
   * - XTC-04
     - A neighbour's preset sweep, cutoff change or mode change changes the filter from its
       track to the reference, so beams that already adapt end matched to the wrong point.
     - medium
     - A neighbour's bank swap clears its taps, which stay zero and frozen until its settling
       span ends. The sequencer turns the cancellers on only after the last beam's sweep.
     - ``top4/xtc_neighbour_swap``, ``top4/xtc_neighbour_mode``, ``top4/xtc_regs4``,
       ``calseq`` unit tests, ``top4/xtc_calibrate``
   * - XTC-05
     - Whole windows per FIFO entry needed about 4,700 bits in the post-equalizer and 3,900 in
       the canceller, past the 4,096-bit limit for flops, and the unit at about 50,000 cells
       is past the limit for a whole-unit layout.
     - low
     - The stores keep one sample per strobe in a delay line and read windows as consecutive
       entries. The canceller is laid out at a reduced size.
     - ``make synth SYN_TOP=nrc_rdc4`` (the canceller's largest store about 1,000 bits),
       ``make pnr UNIT=nrc_xtc UNIT_PARAMS="TAPS 3" UNIT_LIST=rtl/nrc_rdc4.f`` (no DRC
       violation and no negative slack)
   * - XTC-06
     - Under crosstalk more than a third of the phase errors lie outside ``ph_lock_thr``, so
       the +1/-2 counter of an inner beam at 15 to 16 dB never reaches ``TRACK``, and a loop
       in ``TRACK`` falls back to the acquisition gains and slips. The frequency detector's
       off-grid count used the same threshold on wider residuals.
     - high
     - Entry, exit and the off-grid test have their own fields (``TIM_TRACK``), with reset
       values that keep the loop of a channel without crosstalk as it was. The exit has its
       own threshold and a ceiling of up to 1,023, and ``TRACK`` is entered with the counter
       at that ceiling. The timing unit document gives the settings for the crosstalk channel.
     - ``top4/xtalk_acq_4x_plus2_15db`` (fails), ``top4/xtalk_acq_8x_minus2_26db``, the
       crosstalk grid of ``make acquire``, ``timing`` unit tests ``track_exit`` and
       ``random``, ``formal/hold_timing``, ``make xtalk``
   * - XTC-07
     - An exit that crosstalk does not trip must judge hundreds of crossings, so after a real
       loss of lock a thousand or more mistimed bits would leave with nonzero LLRs.
     - high
     - The exit only chooses the gains. A reacquisition span also opens when a short average
       of the LMS error magnitude reaches ``TIM_TRACK.reacq_level``.
     - ``top/lock_loss_*`` and ``top4/lock_loss_*``, ``model/test_beam``. On ``nrc_rdc1`` at
       26 dB a level of 34 passes every lock loss test. On the crosstalk channel at 26 dB a
       level of 32 written after the canceller has converged passes both rdc4 tests, the step
       with ``reacq_confirm`` set. At 15 to 16 dB no level separates a locked beam from a
       mistimed one (known issues)
   * - XTC-08
     - The span closed when phase lock returned, while the stream could still be a bit off
       until the next sync mark, so up to a frame of bits went out wrong and unerased.
     - high
     - After any reacquisition span opens, it ends only when the loops are locked and the
       framer has since accepted a sync mark, in its window or at a realignment. With
       ``TIM_TRACK.reacq_confirm`` set, only a mark found in its window with no slip ends it,
       because a loop locked on a wrong frequency realigns or slips at almost every mark.
     - ``top/fade_slow_plus2``, ``top/lock_loss_*``, ``model/test_beam``, ``make campaign``
   * - HF-01
     - A beam was confirmed only a frame after its first sync, so H first became valid near
       bits 3,500 to 5,000 of a cold start. Until then the acquisition gains let the
       integrator wander (beam 3 of ``top4/xtc_converge``, 0.31 % to 1.6 % off), and first
       sync within 3,000 bits under crosstalk could not be met.
     - high
     - The locked shared pull-in estimate becomes a provisional H, and every beam is clamped
       around it in ``ACQUIRE`` and ``TRACK`` until a beam is confirmed. The sequencer turns
       aiding on when it starts and restates its step budgets.
     - ``top4/hf_cold_4x_15db``, ``hf_cold_4x_26db``, ``hf_cold_8x_15db``,
       ``hf_cold_8x_26db`` (all fail, so the sequencer leaves aiding to firmware, see the
       known issues), ``model/test_shared_pull_in_ends_within_the_window_under_crosstalk``
       (fails). ``make acquire`` with aiding was not run.
   * - HF-02
     - A dropout that covered a mark ended the beam's confirmation, and after its hold the beam
       was loaded from H, replacing a coast frequency good to 4e-5 with one up to the spread
       between tracks (0.15 %) off. The phase error then peaked near 0.23 bit about 330 bits
       later. A scratch across all four tracks dropped H altogether.
     - high
     - A miss whose window overlaps a defect span neither counts toward confirmation nor ends
       it. A beam that resumes from a hold keeps its own coast frequency and is never loaded
       from H.
     - ``top4/hf_dropout_one``, ``top4/hf_dropout_all`` (both fail on the
       acquisition, see the known issues), ``formal/head_freq``, ``head_freq`` unit tests
       ``holds`` and ``random``. ``make campaign`` on ``nrc_rdc1`` was not run again.
   * - HF-03
     - A beam held during shared pull-in kept following the shared integrator, so its period
       moved by up to 2 % in the hold and it could leave ``PULL_IN`` inside it, and the held
       beam slowed the pull-in of the others by its share.
     - medium
     - A held beam leaves the shared set with its own period frozen and is not counted. It
       rejoins, or takes H, only when its hold ends.
     - ``formal/hold_timing`` (the shared set and the load included),
       ``formal/timing_progress``, ``head_freq`` unit test ``holds``, ``top4/hf_cold_dropout``
       (fails on the acquisition)
   * - HF-04
     - A load from H while a beam was already in ``ACQUIRE`` did not restart the slow frequency
       average, so a later dropout coasted on a frequency about 1 % off and slipped.
     - high
     - A load, an exit from pull-in and a clamp that moves the integrator each restart the slow
       frequency average.
     - ``timing`` unit tests ``load``, ``clamp`` and ``random_aid``,
       ``top4/hf_enable_load`` (fails on the acquisition)
   * - HF-05
     - A common speed step beyond the window left every beam in ``TRACK``, unclamped and about
       0.6 % off once H was dropped, with no way back to pull-in. The timing unit slipped
       every 170 bits and left ``TRACK`` only 4,452 bits later.
     - high
     - When the last confirmed beam is lost, a beam is lost at the window's edge, or a
       provisional H confirms no beam within a programmable number of frames, H is dropped
       and every unconfirmed beam returns to shared pull-in, from ``TRACK`` as well, with its
       reacquisition span open.
     - ``head_freq`` unit test ``drops``, ``formal/head_freq`` (every drop has a
       legal cause), ``top4/hf_lock_loss_step_seed2``, ``hf_rate_step_1`` and
       ``hf_rate_step_2`` (the two rate steps fail, see the known issues). The recovery bound of the
       document *Head frequency* is derived, not measured.
