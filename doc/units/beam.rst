Beam datapath
=============

``nrc_beam`` holds one beam's datapath. It registers the ADC pair once and
passes it to the front-end control and the pre-equalizer, and every later unit
takes the output of the unit before it in the same cycle. The units themselves
are specified in their own documents. This page gives only the connections a
reference model needs.

Connections
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - signal
     - connection
   * - ADC input register
     - ``adc_q`` takes ``adc_i`` at every clock edge and resets to zero, so
       ``nrc_fe_ctrl`` and ``nrc_preeq`` see the pair of cycle *t* in cycle
       *t* + 1
   * - beam clear
     - ``beam_flush_q`` takes the inverse of ``enable_i`` at every clock edge
       and resets to one. It is the ``flush_i`` of ``nrc_fe_ctrl`` and
       ``nrc_preeq``
   * - datapath clear
     - ``beam_flush_q`` or the pre-equalizer's ``mode_flush_o`` of the same
       cycle. It is the ``flush_i`` of ``nrc_nco``, ``nrc_interp``,
       ``nrc_timing``, ``nrc_posteq``, ``nrc_xtc``, ``nrc_viterbi``,
       ``nrc_sova`` and ``nrc_framer``. ``nrc_outbuf`` has no clear
   * - front-end mode
     - ``nrc_fe_ctrl.mode_i`` is the pre-equalizer's active mode
       (``status_o.mode``) of the same cycle
   * - defect
     - ``nrc_fe_ctrl.defect_o`` drives ``defect_o`` of the beam, the
       pre-equalizer's ``defect_i`` and ``hold.defect`` in the same cycle
   * - settling hold
     - ``hold.settle`` is the pre-equalizer's ``settle_o`` of the same cycle.
       ``nrc_timing``, ``nrc_posteq`` and ``nrc_xtc`` take ``hold``
   * - LMS qualifier
     - ``lms_adapt_q`` takes ``locked`` and not ``reacquire_q`` and not
       ``fade_q`` (see below) at every clock edge, and reset and the datapath
       clear load it with zero. It is ``adapt_i`` of ``nrc_posteq`` and
       ``nrc_xtc`` in the same cycle
   * - pre-equalized lanes
     - ``lanes_o`` feeds ``nrc_nco``, ``nrc_interp`` and ``nrc_timing`` in the
       same cycle
   * - timing loop
     - ``nrc_timing.freq_o`` and ``corr_o`` feed ``nrc_nco`` in the same
       cycle, and ``nrc_nco.remainder_o`` and ``strobe_o`` feed
       ``nrc_timing``
   * - strobes
     - ``nrc_interp.strobe_o`` feeds ``nrc_posteq``
   * - equalized samples
     - ``nrc_posteq.eq_o`` feeds ``nrc_viterbi`` and ``nrc_sova``, and
       ``nrc_viterbi.tentative_o`` feeds ``nrc_posteq``. In ``nrc_rdc4`` the
       canceller sits between them, as in the next row
   * - crosstalk canceller (``nrc_rdc4`` only)
     - ``nrc_posteq.eq_o`` feeds ``nrc_xtc.eq_i``. ``nrc_xtc.eq_o`` feeds
       ``nrc_viterbi`` and ``nrc_sova.eq_i``, ``tick_o`` feeds
       ``nrc_sova.tick_i``, and ``nrc_viterbi.tentative_o`` feeds
       ``nrc_xtc``. ``nrc_xtc.error_o`` is ``nrc_posteq.error_i`` and takes the
       place of ``nrc_posteq.error_o`` in the fade flag. ``nrc_xtc`` takes
       ``nrc_nco.strobe_o``, the mode of the lanes of the same cycle, the
       target and the canceller settings and tap writes of the beam window.
       ``xtc_neighbour_o`` is a register loaded in every cycle with the lanes,
       the inverse of the datapath clear, ``nrc_timing.status_o.phase_lock``
       and the settling hold
   * - unreliable strobes
     - ``reacquire_q`` or ``fade_q`` (see below) of the same cycle is
       ``nrc_sova.reacquire_i``
   * - fade flag
     - ``nrc_beam_fade`` takes ``gain_code_o``, ``nrc_posteq.error_o``,
       ``locked``, ``defect_o``, ``unreliable`` (see below), ``sova_cfg_i``
       and ``timing_cfg_i.reacq_level`` of the same cycle, and returns
       ``fade_q`` and ``error_high``
   * - detected bits
     - ``nrc_sova.bit_o`` feeds ``nrc_framer``, and ``nrc_framer.beat_o``
       feeds ``nrc_outbuf``
   * - sync search enable
     - ``nrc_framer.search_en_i`` is ``nrc_timing.status_o.phase_lock`` or
       the inverse of ``timing_en`` of the same cycle
   * - monitor taps
     - ``phase_error_o`` is ``nrc_timing.phase_error_o``, ``eq_sample_o`` is
       the detector input (``nrc_posteq.eq_o``, or ``nrc_xtc.eq_o`` in
       ``nrc_rdc4``) and ``beat_o`` is ``nrc_framer.beat_o``, each of the same
       cycle, for the quality monitor
   * - DAC codes
     - ``gain_code_o`` and ``offset_code_o`` come from ``nrc_fe_ctrl`` and
       ``cutoff_code_o`` from ``nrc_preeq``, without further registers

Reacquisition flag
------------------

Bits detected while the loops pull back in are not reliable, and the ECC must
see them as erasures. The common case is a hold that reaches its budget in the
front end (see *Front-end control*, section Hold budgets and disable). The
disable clears both front-end lock bits, and the loops then acquire again on a
signal that is still weak. In a slow fade the timing loop also leaves
``TRACK`` before any defect is flagged, and bits can slip while it pulls in.
The beam therefore keeps one flag, ``reacquire_q``. It is set by a disable, by
a loss of phase lock and by a high LMS error, and it reaches the soft-output
unit as ``reacquire_i``, which erases the bits of the span and applies the
erasure guards around it (see *Viterbi detector and soft-output unit*, section
LLR and erasure).

The exit from ``TRACK`` can be set to judge hundreds of crossings, so that
crosstalk does not trip it (see *NCO, interpolator and timing loop*, section
Loop state). A loop that really loses lock would then leave mistimed bits
unerased for a long time, so the span also opens when the short average of the
LMS error magnitude reaches ``TIM_TRACK.reacq_level``, when six of the
newest 32 strobes carry a large error, when the average stands at 15/16 of
the level while three of the newest 32 strobes are large, or when eight of the
newest 16 strobes carry a moderate error, or when the short average of the
timing loop's phase error reaches a quarter bit in either direction
(``error_high``, from ``nrc_beam_fade``). The first mistimed bits after a bit-rate step come in
short bursts that can leave the average a few LSB under the level and the
count under six for tens of strobes. Noise on a locked beam seldom raises the
average and the count together, so the third test catches these bursts
without a lower level. At 8x the errors of such a burst can also stay just
under the large magnitude while they come in most strobes, which the fourth
test catches. None of the four sees a clean slip. A common rate step in
``TRACK`` can drag the loop through half a bit about 30 to 60 bits after the
step, and the stream that is then one bit off agrees with its own tentative
decisions, so the LMS error falls back near its locked level between short
bursts. Before such a slip the phase error runs steadily towards half a bit in
one direction, which noise on a locked beam without crosstalk seldom does, so
the fifth test opens the span before the first wrong bit or a few bits after
it. The averages and the counts run on while a
span is open and restart from zero only in a defect or while a loop is out of
lock. ``error_high`` sets the flag in every cycle in which it is 1, so a span
cannot end before the errors that opened it have left the average and the
window, and it is not opened again by them.

After a loss of lock the bit stream can be a bit off until the framer has
checked it against a sync mark. A span therefore ends only when every enabled
loop is locked and the framer has since accepted a mark (``sync_found``), or
has no grid to keep (state ``SYNC_SEARCH``, or framing disabled). A sync loss
does not end a span, because the marks missed while the loop was out of lock
count towards ``FRAME_CTRL.loss_limit``, and the framer can declare it soon
after lock returns without any mark having confirmed the grid. After a sync
loss the framer realigns on the next mark it finds anywhere and raises
``sync_found``, so the span ends there. A span therefore lasts until a mark is
accepted, and a channel whose marks cannot be read keeps it open.

A realignment or a slip moves the grid to the mark just found, but it does not
show that the loop now holds it. A loop that has declared phase lock on a wrong
frequency keeps slipping, and the framer then realigns or slips at almost
every mark. With ``TIM_TRACK.reacq_confirm`` set, a mark accepted with
``realign`` or ``slip`` does not count, and the span ends only at a mark found
in its window with no slip, at the earliest one frame after the realignment.
The frame that starts at the realignment or slip is then erased end to end,
which the ECC cannot rebuild. A slip taken in the window is excluded as well,
because the loop of ``top4/lock_loss_step4`` slips by about one bit per frame
and the framer takes most of those marks in its window. At the reset value 0
every accepted mark counts.

A loss of gain or offset lock alone starts no span. The gain loop leaves lock
whenever it follows a fast change of the level, such as a 6 dB step, and the
bits stay good while it does. Such a loss only delays the end of a span that
is already open. Phase lock that has not been reached since the last clear
cannot be lost, so the first acquisition after reset, a beam enable or a mode
change is not erased.

The signals below are taken in the same cycle. The lock bits are
``gain_lock`` and ``offset_lock`` of ``nrc_fe_ctrl.status_o`` and
``phase_lock`` of ``nrc_timing.status_o``, and ``drift_disable`` is the field
of ``nrc_fe_ctrl.status_o``. The enables are ``gain_en`` and ``offset_en`` of
the beam's ``fe_cfg_i`` and ``timing_en`` of its ``timing_cfg_i``, which are
the effective enables after the calibration sequencer. The framer signals are
fields of ``nrc_framer.status_o`` and ``enable`` of ``frame_cfg_i``, and
``reacq_confirm`` is the field of ``timing_cfg_i``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - definition
   * - ``lost``
     - phase_lock_q & ~phase_lock & timing_en
   * - ``locked``
     - (gain_lock \| ~gain_en) & (offset_lock \| ~offset_en) & (phase_lock
       \| ~timing_en)
   * - ``set``
     - ``lost`` \| ``drift_disable`` \| ``error_high``
   * - ``grid``
     - (sync_found & ~(reacq_confirm & (realign \| slip))) \| (state ==
       SYNC_SEARCH) \| ~enable

``phase_lock_q``, ``grid_seen_q`` and ``reacquire_q`` are 0 after reset. At
each edge the first row that applies sets them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - condition
     - next state
   * - datapath clear
     - phase_lock_q' = 0, grid_seen_q' = 0, reacquire_q' = 0
   * - ``set``
     - phase_lock_q' = phase_lock, grid_seen_q' = 0, reacquire_q' = 1
   * - ``locked`` & ``grid_seen_q``
     - phase_lock_q' = phase_lock, grid_seen_q' = 1, reacquire_q' = 0
   * - ``locked``
     - phase_lock_q' = phase_lock, grid_seen_q' = ``grid``, reacquire_q
       unchanged
   * - otherwise
     - phase_lock_q' = phase_lock, grid_seen_q' = 0, reacquire_q unchanged

A strobe that arrives at ``nrc_sova`` in cycle *t* is unreliable when
``reacquire_q`` is 1 in cycle *t*. The flag lags the loops by one cycle, and
the loops judge samples that are still in the pre-equalizer, interpolator and
post-equalizer pipelines, so a lock loss marks strobes that left the ADC a
little after the samples that caused it. ``SOVA.guard_pre`` covers that
delay. The error of a strobe reaches ``error_high`` 10 to 20 strobes after
the strobe plus the rise time of the average, so a beam that sets
``reacq_level`` needs a ``guard_pre`` that reaches back over both.

A ``sync_found`` pulse of the framer lasts one cycle and comes one cycle after
its deciding step (see *Sync and framing*, section Status). When it is 1 in
cycle *t* and ``locked`` is 1 without ``set`` in cycles *t* and *t* + 1,
``grid_seen_q`` is 1 in cycle *t* + 1 and ``reacquire_q`` is 0 from cycle
*t* + 2, so the strobe that reaches ``nrc_sova`` in cycle *t* + 2 is the first
that the span no longer marks. A pulse that meets a loop out of lock or
``set`` is not kept, and the span then waits for the next one. While ``grid``
stays 1 (state ``SYNC_SEARCH``, or framing disabled), the span ends in the
same way two cycles after the first cycle in which ``locked`` is 1.

A disable clears both front-end lock bits at the edge at which
``drift_disable`` rises, so a span started by a disable lasts at least until
both front-end loops lock again. The timing lock bit is cleared by every
datapath clear together with ``phase_lock_q``, so the clear itself starts no
span.

Error level under crosstalk
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``nrc_rdc4`` the LMS error is taken after the crosstalk canceller, so the
error average of a locked beam falls as the taps converge. The table gives
``reacq_average_q`` of beam 1 in ``top4/lock_loss_jump4`` and
``top4/lock_loss_step4`` (4x, 26 dB, each neighbour at -16 dB, canceller on,
timing loop with the crosstalk settings), in units of ``reacq_level``. It was
read by the testbench in windows of 256 bits, over the cycles in which the
average runs.

.. list-table:: Error average of beam 1, 26 dB
   :header-rows: 1
   :widths: 40 22 18 20

   * - state
     - bits
     - largest value
     - window means
   * - acquisition, taps converging
     - 768 to 1,791
     - 44.75 (jump), 53.25 (step)
     - 20.8 to 35.9
   * - locked, taps converged
     - 8,192 to 22,015
     - 26.0 (jump), 26.5 (step)
     - 15.4 to 19.5
   * - half-bit jump at bit 22,000
     - 22,016 to 22,271
     - 49.5
     - 35.4
   * - loop settling after the jump
     - 22,272 to 23,295
     - 36.5
     - 18.4 to 25.1
   * - bit-rate step of -1.5 % at bit 22,000, until the relock
     - 22,016 to 34,559
     - 36.75 to 51.5 in every window
     - 24.7 to 37.2
   * - after the relock of the step
     - 36,096 to 84,000
     - 34.75, and 29.0 or less from bit 36,352
     - 12.8 to 20.9

A level of 32 separates the converged locked beam from the mistimed one at
this SNR on an inner beam. It does not do so on an outer beam, which reads one
neighbour that no beam reads (see *Known issues*, Weaknesses). After both
events the average first reaches 32 in the strobes of bits 22,064 to 22,079,
while the first wrong bits are 22,012 (jump) and 22,042 (step), so
``SOVA.guard_pre`` must be 63. The level must be written
only after the canceller has converged, because during acquisition the
average of a locked beam passes 32. The setting for ``nrc_rdc4`` under
crosstalk is therefore ``reacq_level`` 0 until the taps have converged, then
32, with ``guard_pre`` 63 and ``reacq_confirm`` 1. The lock loss tests write
the level at bit 16,000 and set ``reacq_confirm`` from the start.

.. list-table:: Lock loss tests with the level written at bit 16,000
   :header-rows: 1
   :widths: 30 70

   * - test
     - result
   * - ``top4/lock_loss_jump4``
     - Passes with ``reacq_confirm`` set. The span opens on the level, the
       loop does not leave ``TRACK``, and the framer takes the next mark in
       its window with no slip (bit 22,459), so no frame is erased whole. 575
       bits are erased from the jump to the end of that frame and no error is
       left. Before ``reacq_confirm`` no span opened from bit 16,000 to the
       jump, and the test also passed on channel seeds 2 and 3, which were not
       run again.
   * - ``top4/lock_loss_step4``
     - Passes with ``reacq_confirm`` set, with no unerased error and 12,937 bits
       erased from the step to the end of the frame realigned at bit 36,229.
       ``TRACK`` is left at bit 29,054. Phase lock is declared again at about
       bit 30,300 while the bits are still mistimed, and it is lost again at
       about bit 34,700. In that stretch the framer realigns or slips at almost
       every mark, and the span stays open. With ``reacq_confirm`` at 0 each
       such mark ended the span, the average restarted from zero and took up
       to 160 bits to reach the level again, and 29 errors at bits 30,720 to
       31,776 were left unerased. Levels of 28 and 30 left 24. In the bit-true
       replay, a rule that lets a slip in the window end the span leaves a gap
       of 116 strobes without erasure near strobe 31,900.
   * - ``top4/lock_loss_step4_seed2``
     - The step of ``lock_loss_step4`` on channel seed 2. Passes with no
       unerased error and 6,225 bits erased from the step to bit 29,069.

The level of 32 suits the inner beams only. Beams 0 and 3 each read one
neighbour that no beam reads (tracks -1 and 4), and the canceller cannot
remove it. The table gives ``reacq_average_q`` in units of ``reacq_level`` in
the bit-true replay of ``top4/hf_rate_step_2`` (same channel settings, track
rates within 0.1 % of +0.5 %), which agrees with the RTL, while every beam
was locked from bit 4,800 to the rate step at bit 18,000.

.. list-table:: Error average of a locked beam by position, 26 dB
   :header-rows: 1
   :widths: 40 30 30

   * - beams
     - mean
     - largest value
   * - 1 and 2 (inner)
     - 13.6 and 13.6
     - 21.0 and 20.5
   * - 0 and 3 (outer)
     - 24.3 and 24.0
     - 40.0 and 37.0

At level 32 the spans of the outer beams therefore reopen within tens of
strobes of most marks that close them. From 500 bits after the level was
written to the step, beams 0 and 3 were inside a span in 84 % and 97 % of the
cycles, and their bits were erased although they were good. After a rate
step of -2 % the average of a mistimed outer beam stays within the peaks of
the locked one for about 150 bits (beam 0 first reaches 40 about 150 bits
after the step), while its first wrong bit comes 26 bits after the step. No
level on the average therefore both keeps a locked outer beam free of spans
and opens its span in time (see *Known issues*, Weaknesses).

Error level without crosstalk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives ``reacq_average_q`` of ``nrc_rdc1`` at 26 dB with the
pass-through bank, in units of ``reacq_level``, from the bit-true replay of
``top/lock_loss_step_4x`` and ``top/lock_loss_step_8x`` on the suite seed of
each test and channel seeds 2 to 4. The locked peak is the largest value from
strobe 2,500 to the step, outside any span. The rise is the largest value from
the step to the last strobe at which a span still erases the first mistimed bit
with ``guard_pre`` 63, and the smallest of the four runs is given.

.. list-table:: Error average of ``nrc_rdc1``, 26 dB
   :header-rows: 1
   :widths: 20 40 40

   * - mode
     - locked peak
     - rise in time, smallest
   * - 4x
     - 24 to 27
     - 35
   * - 8x
     - 29 to 32
     - 36

A level of 34 lies between the two in both modes, and the lock loss tests of
``nrc_rdc1`` use it with ``reacq_confirm`` at 0. ``top/lock_loss_step_4x`` and
``top/lock_loss_step_8x`` then leave no unerased error and erase 3,860 and
1,068 bits from the step to the end of the realigned frame (``make test``). At
40 the average reaches the level only after the first mistimed bits in six of
the eight runs. The margin
above a locked beam at 8x is small, so a long read at 8x can open spans on a
locked beam. Such a span erases good bits and loses none.

The average can miss the level by a few LSB on the first mistimed burst. In
the bit-true replay of ``top/lock_loss_late_step_4x`` on channel seed 1 it
reached 33.75 about 24 strobes after the first mistimed bit and the level only
75 strobes after it. The count of large errors covers that case. The table
gives its largest value in the same replays, with ``reacq_level`` 34 (a large
strobe has a magnitude of 14 LSB or more).

.. list-table:: Large strobes among the newest 32, ``nrc_rdc1``, 26 dB
   :header-rows: 1
   :widths: 40 60

   * - replay
     - count
   * - locked, ``lock_loss_step_4x``
     - 2 or less
   * - locked, ``lock_loss_step_8x`` and ``lock_loss_jump_8x``
     - 4 or less
   * - ``lock_loss_late_step_4x``, seed 1, after the step
     - 6 reached 52 strobes before the average reached the level

The first burst can also leave both tests short. In the bit-true replay of
``top4/reacq_step_4x`` on channel seed 3 the average of beam 0 reached 32 about
247 strobes after the step line and 34 only at 306, while three large strobes
stood in the window from strobe 246. The combined test (average at 15/16 of the
level, 32 at level 34, with three large strobes) opens the span at strobe 249.
On ``top/lock_loss_late_step_4x`` seed 6 it opens the span 66 strobes before
the average does. In the replays of the locked beams of ``top4/reacq_step_4x``
(seed 3), ``top4/reacq_step_8x`` (seed 1), ``top/lock_loss_late_step_4x``
(seed 6) and ``top/lock_loss_step_8x`` it never fired before the step.

At 8x the first burst after a rate step can leave all three tests short for
more than 63 strobes, the widest ``guard_pre``, because most of its errors are
12 or 13 LSB at level 34, just under the large magnitude. The count of moderate
strobes reaches 8 within a few strobes of the first wrong bit. The table gives
its largest value on locked beams in the bit-true replay, from the write of the
level (``nrc_rdc4``) or from cycle 10,000 (``nrc_rdc1``) to the step.

.. list-table:: Moderate strobes among the newest 16, 8x, 26 dB
   :header-rows: 1
   :widths: 40 60

   * - replay
     - count
   * - locked, ``top4/reacq_step_8x``, channel ``top4_reacq_early_step_8x``,
       seeds 2 to 4, every beam
     - 4 to 6
   * - locked, ``top/lock_loss_step_8x``, suite seed and seed 11
     - 4 and 5
   * - beam 0, seed 2, after the step
     - 8 within six strobes of the first wrong bit

The setting for ``nrc_rdc4`` was measured at 26 dB only. The timing unit document (*NCO,
interpolator and timing loop*, section Lock under crosstalk) gives 42 for a
locked inner beam at 16 dB and 60 for an outer beam at 15 dB, so at low SNR a
level of 32 would open spans on a locked beam.

The RTL checks the flag with concurrent assertions in ``nrc_beam``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - property
   * - ``a_reacquire_start``
     - ``set`` outside a clear sets the flag at the next edge
   * - ``a_reacquire_end``
     - ``locked`` and ``grid_seen_q`` without ``set`` or a clear clear it
   * - ``a_reacquire_stays``, ``a_reacquire_rise``
     - the flag stays set while a loop is out of lock or the grid is not
       confirmed, and rises only on ``set``
   * - ``a_reacquire_clear``
     - a datapath clear clears it
   * - ``a_grid_seen_rise``, ``a_grid_seen_drop``, ``a_grid_seen_keep``
     - ``grid_seen_q`` rises only on ``grid``, is cleared by a clear, ``set``
       or a loop out of lock, and otherwise stays set while ``locked``
   * - ``a_grid_not_by_loss``
     - ``grid_seen_q`` does not rise on a sync loss or in state ``SYNC_LOST``
       while framing is enabled
   * - ``a_grid_not_by_realign``
     - with ``reacq_confirm`` set, ``grid_seen_q`` does not rise on a
       realignment or a slip while framing is enabled

Fade flag
---------

A fade that stays short of a defect weakens the signal while every loop
remains locked. On the channel of the top-level cases at 20 dB the detector
makes errors once the amplitude is about 1.5 dB down, long before the front
end flags off-track, and an error event of
the PRML detector is often two or more bits long. ``nrc_beam_fade`` therefore
judges the signal itself and keeps a flag, ``fade_q``, that marks strobes as
unreliable in the same way as ``reacquire_q``.

The flag needs two things at once. The gain code must stand
``SOVA.fade_rise`` codes or more above a baseline taken on the good signal,
which tells a fade from a steady low SNR. The short average of the LMS error
magnitude must reach seven eighths of ``SOVA.fade_level``, which tells a fade
from a level change that leaves the SNR high, such as a 6 dB step at 26 dB.
Once the flag is set, the average must fall below three quarters of
``fade_level`` to clear it. The PRML detector already makes errors on a fade
at 20 dB while the average stays some tens of LSB under ``fade_level``, for
several hundred strobes, and with an equalizer that leaves little noise the
gain code passes ``fade_rise`` in that stretch too.

The baseline is loaded with the gain code when every enabled loop is first
locked after a clear. ``gain_q`` also follows the code during the clear, so a
beam whose loops are all disabled, and which is therefore locked in the first
cycle after the clear, still loads the code. The baseline then follows the gain
code with a time constant of 4,096 strobes, and it stands still while the flag
is set and while a defect or reacquisition span is open, so that a fade cannot
drag it along. The average is held over a defect or reacquisition span, so a
fade that is still weak when the span ends is flagged at once. It is also held
while a loop is out of lock with the flag set, because the gain loop can leave
lock on the steep part of a fade. Outside these spans it restarts from zero
when a loop is out of lock. A fast level step makes the gain loop leave lock,
and the large errors of the step would otherwise keep the average up for about
60 strobes after the gain code has settled.

The error magnitude of strobe k is m_k = min(\|e_k\|, 63), where e_k is
``nrc_posteq.error_o.value``. Every register below is 0 after reset and, except
``gain_q``, after a datapath clear. At each edge outside a clear the registers take the values
below, all computed from the values before the edge. ``unreliable`` is
``defect_o``, ``reacquire_q``, ``lost`` or ``drift_disable``, and ``locked``
is the signal of the reacquisition flag, all of the same cycle. ``lost`` and
``drift_disable`` are included because ``reacquire_q`` follows them one cycle
later. ``defect`` is ``defect_o`` alone.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - register
     - next value
   * - ``magnitude_valid_q``, ``magnitude_q``
     - ``error_o.valid``, and m_k when it is set (``magnitude_q`` unchanged
       otherwise)
   * - ``gain_q``
     - ``gain_code_o``, also in a clear
   * - ``average_q`` (12 bits)
     - unchanged when ``unreliable`` is 1 or when ``fade_q`` is 1 and
       ``locked`` is 0, else 0 when ``locked`` is 0, else average_q +
       magnitude_q - (average_q >> 6) when ``magnitude_valid_q``, else
       unchanged
   * - ``base_valid_q``, ``base_q`` (20 bits)
     - 1 and gain_q << 12 when ``base_valid_q`` is 0, ``locked`` is 1 and
       ``unreliable`` is 0. Otherwise ``base_q`` takes base_q + gain_q -
       (base_q >> 12) when ``base_valid_q``, ``magnitude_valid_q``,
       ~``fade_q`` and ~``unreliable`` all hold, and stays unchanged when not
   * - ``rise_threshold_q``
     - (base_q >> 12) + ``fade_rise``
   * - ``gain_late_q``
     - ``gain_q``
   * - ``entry_level_q``
     - (``fade_level`` << 4) - (``fade_level`` << 1)
   * - ``exit_level_q``
     - (``fade_level`` << 4) - (``fade_level`` << 2)
   * - ``level_hit_q``
     - average_q >= exit_level_q when ``fade_q`` is 1, else average_q >=
       entry_level_q
   * - ``enabled_q``
     - ``base_valid_q`` and ``fade_level`` != 0
   * - ``fade_q``
     - ``enabled_q`` and ``level_hit_q`` and gain_late_q >= rise_threshold_q
   * - ``reacq_average_q`` (10 bits)
     - 0 when ``defect`` is 1 or ``locked`` is 0, else
       reacq_average_q + magnitude_q - (reacq_average_q >> 4) when
       ``magnitude_valid_q``, else unchanged
   * - ``reacq_hit_q``
     - ``reacq_level`` != 0 and reacq_average_q >= ``reacq_level`` << 2
   * - ``large_base_q``
     - ``reacq_level`` + (``reacq_level`` >> 1)
   * - ``large_level_q``
     - large_base_q + (``reacq_level`` >> 3)
   * - ``large_valid_q``, ``large_q``
     - 0 when ``defect`` is 1, ``locked`` is 0 or large_level_q is 0, else
       ``magnitude_valid_q``, and (magnitude_q << 2) >= large_level_q
   * - ``large_history_q`` (32 bits), ``large_count_q``
     - cleared under the same condition as ``large_q``, else, when
       ``large_valid_q`` is 1, ``large_q`` shifts in and the count is the
       number of ones in the history
   * - ``large_hit_q``
     - ``reacq_level`` != 0 and large_count_q >= 6
   * - ``near_level_q``
     - (``reacq_level`` << 2) - (``reacq_level`` >> 2)
   * - ``near_hit_q``
     - ``reacq_level`` != 0, near_level_q != 0, reacq_average_q >=
       near_level_q and large_count_q >= 3
   * - ``dense_level_q``
     - ``reacq_level`` + (``reacq_level`` >> 2) + (``reacq_level`` >> 3)
   * - ``dense_q``, ``dense_history_q`` (16 bits), ``dense_count_q``
     - cleared under the same condition as ``large_q``, else
       (magnitude_q << 2) >= dense_level_q, and, when ``large_valid_q`` is 1,
       ``dense_q`` shifts in and the count is the number of ones in the history
   * - ``dense_hit_q``
     - ``reacq_level`` != 0 and dense_count_q >= 8
   * - ``phase_valid_q``, ``phase_q``, ``phase_magnitude_q``
     - ``phase_error_o.valid`` of ``nrc_timing``, and its ``error`` and the
       magnitude of it when it is set (both unchanged otherwise)
   * - ``phase_average_q`` (13 bits, signed)
     - 0 when ``defect`` is 1 or ``locked`` is 0, else phase_average_q +
       phase_q - (phase_average_q >>> 1) when ``phase_valid_q``, else
       unchanged
   * - ``phase_noise_q`` (18 bits, 65,536 after reset and a clear)
     - 65,536 when ``defect`` is 1 or ``locked`` is 0, unchanged while ``unreliable`` is
       1, else phase_noise_q +
       phase_magnitude_q - (phase_noise_q >> 6) when ``phase_valid_q``, else
       unchanged
   * - ``phase_hit_q``
     - ``reacq_level`` != 0, phase_noise_q < 16,384, and phase_average_q >=
       1,024 or phase_average_q <= -1,024

A strobe that arrives at ``nrc_sova`` in cycle *t* is unreliable when
``fade_q`` is 1 in cycle *t*. The error of a strobe reaches the flag 10 to 20
strobes after the strobe, because the tentative decision is taken at depth 8,
and ``SOVA.guard_pre`` reaches back over most of that delay. A gain code that rises by ``fade_rise`` sets ``fade_q`` three cycles
later when the average is already at the entry level. The flag adds nothing to the
detection latency and takes nothing from the timing loop.

``fade_level`` is in quarters of an LSB of the equalized sample, and the
average holds 64 times the mean magnitude, so the level stands for
``fade_level`` << 4 in the average. At the reset value the flag rises at an
average of 392 and falls below 336. The reset values (``fade_rise`` 10, about 1 dB, and
``fade_level`` 28, a mean magnitude of 7 LSB) suit PR(3,4,4,3), whose outer
levels are +-56. A target with other levels needs a level scaled with them.
``fade_level`` = 0 turns the flag off.

``reacq_hit_q``, ``large_hit_q``, ``near_hit_q``, ``dense_hit_q`` or
``phase_hit_q`` is the ``error_high`` of the reacquisition flag. Its average holds 16 times the mean magnitude, over a time constant of 16
strobes, so that it follows a loss of lock within a few tens of strobes.
``reacq_level`` of ``TIM_TRACK`` is in quarters of an LSB like ``fade_level``,
and 0 (the reset value) turns every test off. A strobe is large when its
magnitude reaches 1.625 times the mean that the level stands for (14 LSB at
level 34), and moderate from 1.375 times that mean (12 LSB at level 34). The
level registers lag a write by two cycles, and the counts stand at 0 until
they hold a level other than 0.

The phase error is in units of 1/2,048 bit, so half a bit is 1,024. Its
average holds twice the mean over a time constant of two crossings and weighs
the newest crossing by one half, because the crossings come only every 3 to 9
bits and a slip builds up within five or six of them. The limit of 1,024 in
the average is a mean of a quarter bit. Crosstalk reaches the phase detector
ahead of the canceller, and with each neighbour at -16 dB it spreads the phase
error of a locked beam to an rms of about 450, so the short average would
reach the limit every few hundred crossings. The test is therefore on only
while the mean magnitude of the phase error over about 64 crossings
(``phase_noise_q``, 64 times the mean) stays under an eighth of a bit. That
mean is about 160 on a locked beam without crosstalk at 4x (15 and 26 dB),
210 at 8x and 15 dB with the reset bank, and 360 with crosstalk at 26 dB. It
restarts from half a bit wherever the short average restarts, so the test is
off for about 140 crossings after each lock at 4x and about 180 at 8x. The mean stands still while a span is open (``unreliable``), because a loop that goes on slipping after a rate step would otherwise raise it past the limit and turn the test off before its next slip. The test has no level of its own and is on whenever ``reacq_level`` is
not 0.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - property
   * - ``a_fade_needs_base``
     - the flag is set only with a baseline
   * - ``a_base_still_in_fade``
     - the baseline does not change while the flag is set
   * - ``a_fade_clear``
     - a datapath clear clears the flag and the baseline
   * - ``a_average_restart``, ``a_average_held``
     - the average is 0 after a cycle out of lock outside an unreliable span
       with the flag low, and unchanged after an unreliable cycle or a cycle
       out of lock with the flag set
   * - ``a_base_from_code``
     - a baseline loaded outside a clear is the gain code of two cycles before
   * - ``a_reacq_average_restart``, ``a_reacq_average_range``
     - the reacquisition average is 0 after a defect cycle or a cycle out of
       lock, and never exceeds 1,008
   * - ``a_error_high_off``
     - ``reacq_hit_q``, ``large_hit_q``, ``near_hit_q``, ``dense_hit_q`` and
       ``phase_hit_q`` are 0 after a cycle with ``reacq_level`` = 0
   * - ``a_phase_average_restart``, ``a_phase_average_still``
     - the phase average is 0 and the mean magnitude 65,536 after a defect
       cycle or a cycle out of lock, and both are unchanged after a locked
       cycle without a registered crossing
   * - ``a_phase_noise_range``
     - the mean magnitude never exceeds 131,072
   * - ``a_large_count``, ``a_dense_count``
     - each count equals the number of large or moderate strobes in its
       history

Settings reach the beam from the register bank, whose timing is given in the
interface specification.
