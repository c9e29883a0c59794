NCO, interpolator and timing loop (nrc_nco, nrc_interp, nrc_timing)
====================================================================

Timing recovery works on the pre-equalized lanes (4 samples per channel bit in
both modes). The NCO counts the time to the next strobe in pre-equalized sample
units and marks the word that holds it. The cubic Farrow interpolator forms the
strobed sample from four samples around that point. The timing loop measures
zero crossings of the same lanes against the NCO bit grid and steers the NCO
with a once-only phase correction and a frequency term in its period. The three
modules are wired side by side in ``nrc_beam`` and all take the lanes in the
same cycle.

Unless stated otherwise, NCO quantities are integers in units of 2^-21
pre-equalized sample (one NCO LSB), so 4.0 samples is 8,388,608. ``>>>`` is an
arithmetic shift right (floor division by a power of two), ``clamp(x, lo, hi)``
is ``min(max(x, lo), hi)`` and every other step is exact. A "word" is the
content of ``lanes_i`` in one cycle with ``lanes_i.valid`` high. Its lane count
``L`` is 2 at 4x and 1 at 8x (``lanes_i.mode``). Sample ``sample[0]`` of a word
is at time 0 of that word, ``sample[1]`` (4x only) at time 1, and the last
sample of the previous word at time -1.

Ports
-----

All ports are in the core clock domain. ``rst_ni`` is asynchronous and active
low. ``flush_i`` clears the datapath state listed under Reset and flush and
keeps settings. The local types are in ``nrc_timing_pkg``.

.. list-table:: ``nrc_timing_pkg`` types
   :header-rows: 1

   * - type
     - fields
   * - ``nco_strobe_t``
     - ``valid``, ``base`` (1 bit), ``mu`` (``MU_W`` bits)

.. list-table:: ``nrc_nco``
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``, ``flush_i``
     - in
     - logic
     - clock, reset, datapath clear
   * - ``lanes_i``
     - in
     - ``peq_lanes_t``
     - pre-equalized lanes (``valid`` and ``mode`` are used)
   * - ``freq_i``
     - in
     - logic signed [``FREQ_W``-1:0]
     - frequency term from ``nrc_timing.freq_o``
   * - ``corr_i``
     - in
     - logic signed [``NCO_W``-1:0]
     - phase correction from ``nrc_timing.corr_o``, 0 when none
   * - ``strobe_o``
     - out
     - ``nco_strobe_t``
     - strobe of the word on ``lanes_i`` in the same cycle
   * - ``remainder_o``
     - out
     - logic [``NCO_W``-1:0]
     - the remainder register ``remainder_q``

.. list-table:: ``nrc_interp``
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``, ``flush_i``
     - in
     - logic
     - clock, reset, datapath clear
   * - ``lanes_i``
     - in
     - ``peq_lanes_t``
     - pre-equalized lanes
   * - ``strobe_i``
     - in
     - ``nco_strobe_t``
     - ``nrc_nco.strobe_o``
   * - ``strobe_o``
     - out
     - ``strobe_t``
     - interpolated sample with the defect flag of its word

``nrc_timing`` has one parameter, ``HF_EN`` (bit, default 0). It is 1 in
``nrc_rdc4`` and builds the phasor sums of the shared pull-in (*Head
frequency*, section Phasor pull-in). With 0 they are not built, and
``hf_o.phasor``, ``phasor_re`` and ``phasor_im`` are 0.

.. list-table:: ``nrc_timing``
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``, ``flush_i``
     - in
     - logic
     - clock, reset, datapath clear
   * - ``cfg_i``
     - in
     - ``timing_cfg_t``
     - loop settings
   * - ``hold_i``
     - in
     - ``hold_t``
     - defect and settling holds
   * - ``lanes_i``
     - in
     - ``peq_lanes_t``
     - pre-equalized lanes
   * - ``remainder_i``
     - in
     - logic [``NCO_W``-1:0]
     - ``nrc_nco.remainder_o``
   * - ``strobe_i``
     - in
     - ``nco_strobe_t``
     - ``nrc_nco.strobe_o``
   * - ``hf_i``
     - in
     - ``hf_aid_t``
     - head frequency orders and bounds, all zero in ``nrc_rdc1``
   * - ``freq_o``
     - out
     - logic signed [``FREQ_W``-1:0]
     - frequency register, to ``nrc_nco.freq_i``
   * - ``corr_o``
     - out
     - logic signed [``NCO_W``-1:0]
     - phase correction, to ``nrc_nco.corr_i``
   * - ``status_o``
     - out
     - ``timing_status_t``
     - frequency, estimate, locks, coasting
   * - ``phase_error_o``
     - out
     - ``phase_error_t``
     - phase detector error for the quality monitor
   * - ``hf_o``
     - out
     - ``hf_beam_t``
     - loop state, window results and phasor results for the head
       frequency unit

NCO
---

The remainder register ``remainder_q`` (24 bits, unsigned, 3 integer and 21
fractional bits) is the time from sample 0 of the current word to the next
strobe. With ``carry_q`` it is the observation point of the timing loop
latency. The period register is ``period_q = 8388608 + freq_i`` of the
previous cycle, with ``freq_i`` sign-extended. Its 20-bit range is the period clamp, so the period
always lies in [3.75, 4.25) samples.

In every cycle, with ``L`` taken as 0 when ``lanes_i.valid`` is low:

.. code-block:: text

   strobe    = lanes_i.valid and remainder_q < L * 2^21
   c         = clamp(corr_i, -2^20, 2^20 - 1)
   s         = remainder_q - L * 2^21 + (strobe ? period_q : 0) + c + carry_q
   remainder_q <= max(s, 0)
   carry_q     <= min(s, 0)

``strobe_o.valid`` is ``strobe``, ``strobe_o.mu`` is ``remainder_q[20:13]``
(truncated) and ``strobe_o.base`` is ``remainder_q[21]`` at 4x and 0 at 8x.
The strobed point is ``base + mu/256`` samples after sample 0 of the word.

The correction is added once, in the cycle it arrives. A negative correction
that would take the remainder below zero is split: the remainder stops at 0,
and the unused part (``carry_q``) is added in the next cycle. That cycle always
carries a strobe at ``base`` 0 and ``mu`` 0 when its word is valid, so its
period and the unused part are added together. For example, at 4x a remainder
of 2.05 with a correction of -0.10 gives no strobe in that word, remainder 0 and
a carry of -0.05. The next word strobes at 0 (the strobe that fell in the word
just passed arrives 0.05 samples late instead of being lost) and the remainder
becomes ``P - 2 - 0.05``.

In a valid stream ``carry_q`` is never below -0.5 samples. Because the period
is at least 3.75 samples and ``c >= -0.5``, ``s >= 0`` in every strobe cycle,
so the next strobe never falls in the same word and at most one strobe is given
per cycle. In a cycle without a strobe
``remainder_q >= L``, ``c <= 0.5 < L`` and the remainder shrinks. The remainder
therefore stays below 4.75 samples in a valid stream and never wraps.
Corrections that arrive while ``lanes_i.valid`` is low are added as above with
``L`` = 0. Strobes on consecutive cycles are normal at 4x.

Interpolator
------------

The strobe of word *k* (on ``lanes_i`` in cycle *k*) uses four consecutive
samples ``xm, x0, x1, x2`` of the pre-equalized stream, where ``x0`` is the
sample at ``base`` and the strobed point lies between ``x0`` and ``x1``. With
``w[k]`` the words in the order they were valid:

.. list-table::
   :header-rows: 1

   * - case
     - ``xm``
     - ``x0``
     - ``x1``
     - ``x2``
   * - 4x, base 0
     - ``w[k-1].sample[1]``
     - ``w[k].sample[0]``
     - ``w[k].sample[1]``
     - ``w[k+1].sample[0]``
   * - 4x, base 1
     - ``w[k].sample[0]``
     - ``w[k].sample[1]``
     - ``w[k+1].sample[0]``
     - ``w[k+1].sample[1]``
   * - 8x
     - ``w[k-1].sample[0]``
     - ``w[k].sample[0]``
     - ``w[k+1].sample[0]``
     - ``w[k+2].sample[0]``

A word that precedes the last flush or reset counts as all zero. The output is
a cubic Lagrange interpolation in Farrow form, with the sub-filters scaled by 6
and Horner evaluation in ``mu`` (0 to 255):

.. code-block:: text

   v3 = -xm + 3*x0 - 3*x1 + x2
   v2 = 3*xm - 6*x0 + 3*x1
   v1 = -2*xm - 3*x0 + 6*x1 - x2
   g2 = 4*v2 + ((mu*v3 + 32) >>> 6)
   g1 = 4*v1 + ((mu*g2 + 128) >>> 8)
   t  = (mu*g1 + 128) >>> 8
   y  = clamp(x0 + ((t*10923 + 131072) >>> 18), -512, 511)

``t`` is 24 times the interpolated offset from ``x0``, and 10923/2^18 stands
for 1/24. ``strobe_o.sample`` is ``y``. ``strobe_o.defect`` is
``lanes_i.defect`` of word *k*. ``strobe_o.valid`` is high for exactly one
cycle per strobe, in order, and strobes may leave on consecutive cycles.

The interpolator keeps the last four words and the strobes of the last three,
all shifted only on valid words. The window of word *k* is complete once word
*k*\ +2 has been registered, so the computation starts in the cycle after word
*k*\ +2 was on ``lanes_i``. With a continuous valid stream ``strobe_o`` carries
the strobe of word *k* in cycle *k*\ +12 (``INTERP_LATENCY`` = 12) in both
modes. The pipeline has nine stages: window selection with the sub-filters,
then ``mu*v3``, ``g2``, ``mu*g2``, ``g1``, ``mu*g1``, ``t``, ``t*10923``, and
the final sum with clamp. Every stage holds at most one carry chain or one
8 x 18 bit product.

Phase detector
--------------

The phase detector looks at every valid word together with the last sample of
the previous valid word (``prev``). The first valid word after reset, a flush
or ``timing_en`` low has no ``prev``, so its pair 0 is never a crossing, while
its pair 1 is tested as in any other word. The candidate pairs ``(a, b)`` (a
earlier) are:

.. list-table::
   :header-rows: 1

   * - pair
     - 4x
     - 8x
     - offset ``o``
   * - 0
     - ``(prev, sample[0])``
     - ``(prev, sample[0])``
     - -1
   * - 1
     - ``(sample[0], sample[1])``
     - not used
     - 0

A pair is a falling crossing when ``a >= 0`` and ``b < 0`` and a rising
crossing when ``a < 0`` and ``b >= 0``. It qualifies when its swing
``|a - b|`` (the sum of the magnitudes of the two samples around the crossing)
is at least ``pd_amp_thr``. A word gives a phase error when exactly
one pair qualifies and that pair is not pair 0 directly after a qualified last
pair of the previous valid word (pair 1 at 4x, pair 0 at 8x). At 4x two
qualified pairs in one word are both ignored.

Two crossings one sample apart are a noise glitch on one edge, so only the
first is used. The flag ``last_cross_q`` holds whether the last pair of the
previous valid word qualified, and a clear resets it. The rule matters at 8x,
where a word holds one pair and nothing else drops a glitch. With the
pass-through bank the 8x lanes keep every second sample of the AFE output, so
their noise is 3 dB higher than at 4x and glitches are far more common. Their
residuals lie near half a bit, and without the rule the window means of the
frequency detector scatter past ``fd_lock_thr``, so that frequency lock at 8x
comes late or several tenths of a percent off and phase lock misses the
acquisition budget of the calibration sequencer.

The crossing point is found without a divider by eight comparisons, for the
odd ``m`` from 1 to 15:

.. code-block:: text

   D(m) = (16 - m)*a + m*b
   f    = number of m with D(m) >= 0   (falling)
          number of m with D(m) <= 0   (rising)
   tau  = o*2^21 + f*2^18

``f`` (0 to 8) is ``8*a/(a-b)`` rounded to the nearest eighth of a sample,
halves up. The expected crossing lies ``E = exp_phase * 2^15`` after each grid
point, that is ``exp_phase``/256 of a nominal bit. The grid points are the
next strobe (``remainder_q``) and the strobes before it (``remainder_q - j*P``)
for the remainder and the period register ``P`` of the NCO in the cycle of the
word. The error is

.. code-block:: text

   e = tau - remainder_q - E + j*P

for the smallest ``j`` in 0 to 3 with ``e + (P >>> 1) >= 0``. So ``e`` lies in
[-floor(P/2), ceil(P/2)) and is positive when the crossing is late. It is a
24-bit signed value. The word of cycle *t* gives ``e`` in cycle *t*\ +2
(register ``pd_error_q``), together with the direction of its crossing
(``pd_fall_q``, 1 for a falling crossing). In the same cycle ``phase_error_o.valid`` is high
and ``phase_error_o.error`` is ``e >>> 12`` (12 bits, 2^-9 sample per LSB),
whatever the loop state. No error is given while ``flush_i`` is high or
``timing_en`` is low in the cycle of the word or the next one.

Loop filter
-----------

Loop state
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - ``freq_lock``
     - ``phase_lock``
     - frequency updates
     - correction
   * - ``PULL_IN``
     - 0
     - 0
     - frequency detector, once per window
     - none
   * - ``ACQUIRE``
     - 1
     - 0
     - integral path with ``ki_acq_shift``
     - ``kp_acq_shift``
   * - ``TRACK``
     - 1
     - 1
     - integral path with ``ki_trk_shift``
     - ``kp_trk_shift``

The state is ``PULL_IN`` after reset, a flush, or while ``timing_en`` is low.
It moves to ``ACQUIRE`` in the cycle after a pull-in window that passed the
lock test, or in the cycle after any cycle of ``PULL_IN`` with ``fd_en`` low.
``ACQUIRE`` moves to ``TRACK`` at the end of the update that takes the lock
counter to 31. That update loads the counter with the ceiling ``C`` of
``TRACK`` (below) instead of 31, so the state reads ``TRACK`` in the first
cycle in which ``lock_count_q`` reads ``C``, and the exit test judges a full
ceiling of crossings from its first cycle. A loop that has just entered
``TRACK`` still settles from the acquisition gains, and with a wide exit
threshold a counter started at 31 lets it drop back soon after entry. With the
reset values ``C`` is 31, and nothing changes. ``TRACK`` returns to ``ACQUIRE``
at the end of the update that takes the counter to 0. The only ways back to
``PULL_IN`` are a flush, ``timing_en`` low and a return ordered on ``hf_i``
(see Head frequency aiding). Nothing changes state during a hold.

The counter rises by 1 and falls by 2, so it climbs only while more than two
thirds of the errors lie inside the threshold of the state. Entry and exit
have their own threshold, and ``TRACK`` has its own ceiling:

.. list-table::
   :header-rows: 1

   * - state
     - threshold
     - counter range
   * - ``ACQUIRE``
     - ``T_entry = ph_lock_thr * 2^14``
     - 0 to 30
   * - ``TRACK``
     - ``T_exit = ph_exit_thr * 2^14``
     - 0 to ``C = 2^m - 1``, ``m = clamp(ph_exit_shift, 5, 10)``

A threshold must sit above the spread of the detector error at the working
SNR, not at the wanted phase accuracy. At 4 samples per bit and BER 1e-3 on
PR(3,4,4,3) the error has a standard deviation of about 0.6 sample, and the
default of 1 sample (128) passes about 90 % of the errors when locked. Without
lock the error is spread evenly over one bit, so a threshold of ``thr`` passes
a fraction ``thr/256`` of it and the counter falls while ``thr`` is below 170.
A threshold near half a period passes most errors of an unlocked loop, and a
loop can then declare lock on a wrong frequency and hold it, so neither
threshold may be set at 171 or above. With a threshold of 0.5 sample the loop
never leaves ``ACQUIRE`` at that SNR and keeps the acquisition gains.

The reset values (``ph_exit_thr`` 128, ``ph_exit_shift`` 5) make the exit test
the same as the entry test. A wider exit threshold and a higher ceiling make
the exit judge hundreds of crossings, so that the spread of a locked loop under
crosstalk does not trip it. The exit then only chooses the gains, and the
erasure of mistimed bits does not wait for it (see *Beam datapath*, section
Reacquisition flag). After a real loss of lock, with errors spread evenly, the
counter falls on average by ``2 - 3 thr/256`` per crossing from ``C``, so the
loop leaves ``TRACK`` after about ``C / (2 - 3 ph_exit_thr/256)`` used
crossings. The count is a random walk, so this is a mean. The loop must leave
``TRACK`` within ``2 C / (2 - 3 ph_exit_thr/256)`` used crossings of a loss of
lock, which a loss at ``C`` = 63 and a threshold of 128 or at ``C`` = 255 and
150 passes far more often than 99 times in 100. Near a threshold of 170 the
mean grows without bound and the loop leaves ``TRACK`` through the spread of
the walk alone. Data at minimum run three gives about 0.22 used crossings per
bit in both modes (the grid is 4 pre-equalized samples per bit at 4x and 8x),
so the span is about ``9 C / (2 - 3 ph_exit_thr/256)`` bits.

Lock under crosstalk
~~~~~~~~~~~~~~~~~~~~

Crosstalk from the adjacent tracks is independent of the beam's own data, so
in lock it adds zero-mean noise to every crossing and widens the spread of the
phase error. On the inner beam of the crosstalk channel (each neighbour at
-16 dB, skews within 8 bits either way) the error of a loop held in ``TRACK``
has an rms value of 1.03 sample at 15 dB and 0.90 sample at 21 dB, against
1.15 sample for an error spread evenly over the bit. A locked loop differs
from an unlocked one only by a weak core in its error distribution, and the
+1/-2 counter with the reset thresholds loses it. In the floating-point loop
with the reset thresholds and ``TRACK`` gains 6 and 14, the beam at 15 dB never reached ``TRACK`` and slipped 273
times (4x) and 188 times (8x) in 6x10^4 bits under the acquisition gains. At
21 dB it left ``TRACK`` 13 and 6 times. The settings below are for this
channel, and the reset values stay as they are for a channel without
crosstalk.

A test on the sum of the newest 2^k errors against 2^k times the threshold
was also studied, and it is not built because it does not help on this
channel. The sums of a locked loop narrow by the same factor as those of
noise, because the errors of both spread over the whole bit. The errors of a
loop whose phase drifts are wrapped into the bit one at a time, so a sum over
a stretch in which the phase moves by half a bit or more cancels out. In the
table below, every sum threshold at which a locked loop in ``ACQUIRE`` passes
more than two thirds of its sums also passes more than two thirds of the sums
of noise.

.. list-table:: Fraction of lock tests that pass, 4x
   :header-rows: 1
   :widths: 30 8 8 8 8 8 8 8 8

   * - errors
     - 1, 128
     - 1, 150
     - 1, 160
     - 1, 170
     - 2, 112
     - 4, 80
     - 8, 48
     - 8, 64
   * - locked, ``TRACK``, 15 dB
     - 0.609
     - 0.692
     - 0.725
     - 0.759
     - 0.745
     - 0.747
     - 0.665
     - 0.797
   * - locked, ``TRACK``, 21 dB
     - 0.701
     - 0.784
     - 0.814
     - 0.842
     - 0.796
     - 0.795
     - 0.703
     - 0.831
   * - locked, ``ACQUIRE``, 15 dB
     - 0.548
     - 0.632
     - 0.669
     - 0.706
     - 0.705
     - 0.717
     - 0.632
     - 0.776
   * - locked, ``ACQUIRE``, 21 dB
     - 0.655
     - 0.734
     - 0.767
     - 0.797
     - 0.778
     - 0.797
     - 0.744
     - 0.855
   * - drift of 0.5 %
     - 0.501
     - 0.585
     - 0.624
     - 0.658
     - 0.670
     - 0.681
     - 0.596
     - 0.734
   * - drift of 2 %
     - 0.506
     - 0.592
     - 0.634
     - 0.673
     - 0.671
     - 0.694
     - 0.638
     - 0.779
   * - white noise
     - 0.518
     - 0.603
     - 0.642
     - 0.682
     - 0.730
     - 0.747
     - 0.683
     - 0.817

The column heads give the number of errors summed and the threshold. At 8x every fraction lies within
0.03 of the 4x value. The loop was locked on the crosstalk-free copy of the
track up to bit 8,000 and then took the crosstalk, because it can pull in on a
wrong frequency under crosstalk. The errors were counted from bit 12,000 to
bit 60,000 with the loop held in ``TRACK`` (an exit threshold above half a
bit) or in ``ACQUIRE`` (``ph_lock_thr`` 0), with ``TRACK`` gains 6 and 14.
The drift rows add a steady phase ramp to the 15 dB errors held in ``TRACK``
and wrap each error into the bit. The noise row is the loop in ``ACQUIRE`` on
the white noise of the model test below.

.. list-table:: Settings for the crosstalk channel
   :header-rows: 1
   :widths: 22 10 68

   * - field
     - value
     - reason
   * - ``ph_lock_thr``
     - 160
     - A locked loop in ``ACQUIRE`` passes 0.669 (15 dB) to 0.767 (21 dB)
       and noise 0.642. At 150 the beam at 15 dB passes 0.632 and never
       enters ``TRACK``.
   * - ``ph_exit_thr``
     - 160
     - A locked loop in ``TRACK`` passes 0.725 to 0.814 and an unlocked one
       0.62 to 0.64, so the counter rises in lock and falls after a loss.
   * - ``ph_exit_shift``
     - 7
     - C = 127. No settled loop left ``TRACK``. With 6 the 8x beam at 15 dB
       left ``TRACK`` once at bit 28,956, long after it had settled, and with
       5 settled loops left it at 15 and 16 dB in both modes.
   * - ``fd_win_shift``
     - 6 under the calibration sequencer, 7 otherwise
     - Windows of 128 bits average the crosstalk on the residuals, so
       ``PULL_IN`` ends nearer the bit rate. The figures of ``make xtalk`` and
       ``make xtalk-rtl`` use 7. The sequencer's acquisition needs the reset
       value 6, because with 7 frequency lock comes too late for its phase
       step and it fails every beam at bit 857 (``top4/xtalk_acq_8x_minus2_26db``
       at 8x, -2 % and 26 dB).
   * - ``fd_grid_thr``
     - 144
     - With ``fd_win_shift`` 7 every point reached ``TRACK`` by bit 2,418.
       With windows of 64 bits a value of 160 pulled in on a wrong
       frequency at 4x, 19 and 21 dB, and 128 reached ``TRACK`` only at bit
       7,380 at 4x, 15 dB.
   * - ``kp_trk_shift``, ``ki_trk_shift``
     - 6, 14
     - Half the proportional gain of the reset value with the same damping.
       With ``ki_trk_shift`` 13 the loop slipped in ``TRACK`` at 15 to 17 dB.
   * - ``reacq_level``
     - 0, then 32
     - 0 until the canceller has converged, then 32 at 26 dB (see *Beam
       datapath*, section Reacquisition flag). At low SNR no level fits the
       field. The short error average of a locked loop reaches 42 (inner
       beam with the canceller, 16 dB) and 60 (outer beam with the
       canceller, 15 dB), while a half-bit phase jump without crosstalk
       lifts it to only 43 or 44. Until the loop leaves ``TRACK`` nothing
       then erases the bits of a real loss of lock on this channel.
   * - ``reacq_confirm``
     - 1
     - After a rate step the loop can declare lock on a wrong frequency, and
       the framer then realigns at almost every mark. With 0 each
       realignment ends the span (see *Beam datapath*, section Reacquisition
       flag). With 1 the frame at a realignment or slip is erased whole.
   * - ``SOVA.guard_pre``
     - 16, then 63
     - The reset value while ``reacq_level`` is 0, and 63 with the level
       set. The average of the inner beam at 26 dB reached 32 between 52
       and 67 bits after the first wrong bit of a half-bit jump.

The floating-point loop of the inner beam gave the following with these
settings over 6x10^4 bits per point. Slips are counted from bit 6,000, as in
the error count of ``make xtalk``.

.. list-table:: Floating-point loop of the inner beam with the crosstalk settings
   :header-rows: 1

   * - mode
     - SNR (dB)
     - first ``TRACK`` (bit)
     - exits from ``TRACK``
     - slips after bit 6,000
   * - 4x
     - 15
     - 2,398
     - 1
     - 3
   * - 4x
     - 16
     - 2,418
     - 1
     - 4
   * - 4x
     - 17
     - 2,304
     - 1
     - 1
   * - 4x
     - 19
     - 2,224
     - 0
     - 0
   * - 4x
     - 21
     - 2,045
     - 0
     - 0
   * - 8x
     - 15
     - 2,100
     - 1
     - 3
   * - 8x
     - 16
     - 1,697
     - 1
     - 0
   * - 8x
     - 17
     - 1,567
     - 0
     - 0
   * - 8x
     - 19
     - 1,142
     - 0
     - 0
   * - 8x
     - 21
     - 2,019
     - 0
     - 0

Every exit came 3,100 to 3,700 bits after the first entry and before bit
6,200. ``PULL_IN`` still ends with the frequency a few tenths of a percent
off, the counter lets that loop into ``TRACK``, and the ``TRACK`` gains do
not pull it in. The loop slips a few times, leaves ``TRACK``, and enters it
again at the right frequency within 2,400 bits. The slips after bit 6,000
belong to this second acquisition. No loop left ``TRACK`` after it had
settled.

A forced loss of lock at bit 22,000 was run at 15 and 21 dB in both modes.
After a rate step of -1.5 % the loop left ``TRACK`` 3,804 to 6,337 bits after
the step and slipped 66 to 97 times on the way. The stated span for these
settings is 2,032 used crossings, about 9,100 bits. After a half-bit jump of
the track the loop pulled back in ``TRACK`` without a slip at 21 dB and at
8x, 15 dB. At 4x, 15 dB it left ``TRACK`` 2,204 bits after the jump, with one
slip.

Noise still enters ``TRACK``. An unlocked loop passes 0.624 to 0.642 of its
errors at 160, so the counter falls by only 0.07 to 0.13 per crossing and its
spread alone takes it to 31 now and then. When the signal of a 30 dB channel
gave way to white noise at bit 8,999, the loop left ``TRACK`` at bit 9,975 and
entered it again at bit 11,957, and eight more times by bit 30,000.
``phase_lock`` therefore does not tell a locked inner beam from an unlocked
one on this channel. At 15 dB a locked loop in ``ACQUIRE`` passes only 0.669
at 160, so no threshold separates the two there.

The full floating-point receiver with these settings (``make xtalk
XTALK_JOBS=3``, about 2x10^5 counted bits per point, 15 to 21 dB at 4x) still
slips and leaves ``TRACK``. The slips and exits of each beam are the same with
the canceller off and on, because the loop never reads the canceller's output.

.. list-table:: Slips and exits from ``TRACK`` in ``make xtalk``, seven points per row
   :header-rows: 1

   * - beam
     - canceller
     - slips
     - exits
     - points with either
   * - inner
     - off
     - 17
     - 6
     - 15, 16, 17 dB
   * - inner
     - on
     - 18
     - 6
     - 15, 16, 17 dB
   * - 0
     - off
     - 26
     - 8
     - 15, 16, 17 dB
   * - 0
     - on
     - 25
     - 8
     - 15, 16, 17 dB
   * - 3
     - off
     - 14
     - 7
     - 15, 16, 18, 20, 21 dB
   * - 3
     - on
     - 14
     - 7
     - 15, 16, 18, 20, 21 dB

Over the 42 points with crosstalk this gives 114 slips and 42 exits,
against 270 and 92 with the settings that these replace (both thresholds
170, ``ph_exit_shift`` 6, ``fd_grid_thr`` 160, windows of 64 bits), which
were measured before ``TRACK`` was entered at the counter's ceiling. The inner
beam without crosstalk left ``TRACK`` once at 15 dB with these settings and
did not slip. Note that these settings are for the crosstalk channel only.

These figures come from ``dv/model/lock_study.py`` on the floating-point loop
(``--rates`` for the pass rates, ``--losses`` for the forced losses) and from
``make xtalk``. Apart from the run below, the bit-true loop was not run with
the new settings.

Slips at 26 dB
^^^^^^^^^^^^^^

The loop also slips at nominal SNR, on any beam whose acquisition goes wrong.
``top4/xtc_converge`` (26 dB, each neighbour at -16 dB through the read
response, these settings with ``fd_win_shift`` 6, the value for the
calibration sequencer, which the testbench uses for every crosstalk read) was
replayed through the bit-true model from the traces of its ``make test`` run,
and the strobes of beam 3 slip 52 times against the bit grid of its track. The
framer shows them as 14 frames with the slip flag. ``PULL_IN`` ends at bit 247
with the frequency 0.31 % off, and under the acquisition gains the error grows
to 1.6 % with 17 slips. At bit 1,809 the counter takes the loop into ``TRACK``
while it is still 0.61 % off. A loop drifting at that rate passes 0.57 to 0.66
of its errors at 160, so the counter falls only slowly and its spread reaches
31 now and then. The ``TRACK`` gains cannot pull in such an error. The loop
slips every 170 bits, 27 times, while the counter runs down from 127, and it
leaves ``TRACK`` at bit 6,261. It enters again at bit 7,285 at -0.13 %, leaves
at bit 10,488 and settles after a third entry at bit 10,924, within 0.08 %,
with 8 more slips from the first exit on. Beam 1 leaves ``PULL_IN`` 1.58 % off
and slips 18 times in ``ACQUIRE`` before its first frame. On frequency in
``TRACK``, it then leaves at bit 4,151 after 1,000 bits in which only 0.52 to
0.53 of its errors passed, and two slips at bits 4,277 and 4,340 cost the
frame that does not match. Beams 0 and 2 left ``PULL_IN`` 0.23 % and 1.76 %
off, entered ``TRACK`` within 0.05 % and slipped 3 and 12 times in all.

The outer beam is not special. The loop reads the uncancelled signal on every
beam, so the track outside the band adds as much phase error as a neighbour
inside it, and the canceller removes neither. In the floating-point loop on
the channel seed of the test, beam 3 slipped 47 times, 6 times with the
out-of-band track left out, and beam 1 slipped 46 times. Over that seed and
three more, beam 3 slipped 58 times, against 539, 303 and 168 for beams 0 to
2. The slips follow from the acquisition under crosstalk. The frequency
detector ends ``PULL_IN`` up to 1.8 % off, the acquisition gains slip under
the spread of the errors, and the counter cannot tell a drifting loop from a
locked one. The stream agrees with the bit-true model, and no fault of the RTL
was found.

None of the changes of these settings that were tried removed the slips on
every beam of the run. The table gives the slips of each beam in the bit-true
replay with the named fields changed and the others kept.

.. list-table:: Slips of ``top4/xtc_converge`` in the bit-true replay, by setting
   :header-rows: 1

   * - fields changed
     - beam 0
     - beam 1
     - beam 2
     - beam 3
   * - none (settings of the testbench)
     - 3
     - 20
     - 12
     - 52
   * - every timing field at its reset value
     - 105
     - 141, no ``TRACK``
     - 125, no ``TRACK``
     - 130
   * - ``fd_win_shift`` 7
     - 0
     - 43
     - 2
     - 48
   * - ``fd_lock_thr`` 64
     - 23
     - 20
     - 5
     - 22
   * - ``fd_grid_thr`` 128
     - 10
     - 20
     - 12
     - 52
   * - ``ph_lock_thr`` 144
     - 104
     - 119
     - 15
     - 48
   * - ``ki_acq_shift`` 10
     - 12
     - 23
     - 395
     - 2
   * - ``kp_acq_shift`` 3, ``ki_acq_shift`` 10
     - 3
     - 24
     - 108
     - 2
   * - ``pd_amp_thr`` 8
     - 0
     - 38
     - 113
     - 3
   * - ``pd_amp_thr`` 12
     - 11
     - 38
     - 25
     - 3
   * - ``fd_win_shift`` 7, ``ki_acq_shift`` 10
     - 2
     - 4
     - 2
     - 47
   * - ``fd_win_shift`` 7, ``kp_acq_shift`` 3, ``ki_acq_shift`` 10
     - 0
     - 23
     - 90
     - 18

A frequency lock threshold of 64 leaves the end of ``PULL_IN`` of beam 1 where
it was, 1.58 % off, so under this crosstalk the mean of its last window lay
within 0.2 %. A narrower acquisition loop settles beam 3, whose pull-in ends
near the bit rate, and fails beam 2, whose pull-in ends 1.76 % off. Windows of
128 bits help beams 0 and 2, and with a weaker acquisition integral beam 1 as
well, but not beam 3. A higher crossing amplitude threshold helps beam 3 at
the cost of beam 1 or 2. A lower entry threshold keeps the loop longer under
the acquisition gains, which slip. The reset values are worse than all of
these. Each row is one channel seed, so a row without slips would still have
to hold on others. The settings of the testbench are therefore left as they
are, and the test stays a known failure. These figures come from
``dv/model/timing_trace.py`` on the run folder of the test and from
``dv/model/lock_study.py --head`` on the channel case of the test at its seed
and at seeds 1 to 3.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - width
     - meaning
   * - ``acc_q``
     - 32, signed
     - frequency integrator, 12 bits below the NCO LSB;
       ``freq_o = acc_q >>> 12``
   * - ``est_q``, ``est_prev_q``
     - 32, signed
     - frequency estimate and the one before it, in the format of ``acc_q``
   * - ``phase_q``
     - 38, signed
     - NCO phase advance in the current estimate span
   * - ``sum_q``
     - 42, signed
     - frequency detector residual sum
   * - ``lock_count_q``
     - 10
     - phase lock counter

All additions to ``acc_q`` saturate to its 32-bit range, so ``freq_o`` stays in
[-2^19, 2^19 - 1]. In ``PULL_IN`` the frequency register also stays inside the
pull-in range of plus or minus 2^18 NCO LSB (0.125 sample per bit, 3.125 %),
described under Frequency detector.

Pipeline
~~~~~~~~

Let ``hold`` be the loop hold of the cycle of the step, defined under Holds and
coasting. An error ``e`` in ``pd_error_q`` in cycle *u* is used as follows.

Cycle *u* (first loop-filter stage), with the shifts chosen by ``phase_lock``
of cycle *u*:

.. code-block:: text

   corr_o   <= e >>> kp_shift   when the state is ACQUIRE or TRACK,
                                hold is low and timing_en is high, else 0
   inc_q    <= (e * 2^12) >>> ki_shift              (36 bits)
   rho_q       <= e - e_prev_q[f] + k*P,   k in {-1, 0, 1}
   good_q      <= -T_entry < e < T_entry
   track_good_q <= -T_exit < e < T_exit
   rho_ok_q    <= prev_ok_q[f] and not hold
   e_prev_q[f] <= e,   prev_ok_q[f] <= not hold

``f`` is ``pd_fall_q``, so each direction keeps its own last error
(``e_prev_q[1]`` for falling and ``e_prev_q[0]`` for rising crossings) and its
own flag. Both flags of ``prev_ok_q`` are also cleared in every cycle of a hold
and by a flush, reset or ``timing_en`` low. ``P`` is the NCO period register in cycle *u*, and ``k`` is
chosen so that ``rho_q`` lies in [-floor(P/2), ceil(P/2)):

.. code-block:: text

   d = e - e_prev_q[f]
   k = 1    when d + (P >>> 1) < 0
   k = -1   when d + (P >>> 1) - P >= 0
   k = 0    otherwise

Each of the three candidates and each test is a sum of three terms, so the stage
holds one carry chain. ``rho_q`` is 24 bits, signed.

Cycle *u*\ +1 (second stage), with the state and ``hold`` of that cycle:

* In ``ACQUIRE`` or ``TRACK`` without a hold, ``acc_q`` gains ``inc_q`` and the
  lock counter moves. In ``ACQUIRE`` it takes ``count + 1`` when ``good_q``
  is set, or ``C`` when ``count + 1`` reaches 31 (the update that enters
  ``TRACK``), otherwise ``max(count - 2, 0)``. ``C`` is taken from
  ``ph_exit_shift`` of the same cycle. In ``TRACK`` it takes
  ``min(count + 1, C)`` when ``track_good_q`` is set, otherwise
  ``max(count - 2, 0)``. A counter above a ceiling that was lowered by a
  register write therefore drops to the ceiling on its next passing error.
  While ``at_edge_q`` is set (see Window clamp) every error fails, and in
  ``TRACK`` the counter takes 0, so that the update leaves ``TRACK``.
* In ``PULL_IN`` without a hold, ``rho_q`` joins ``sum_q`` when ``rho_ok_q`` is
  set.

``corr_o`` is 0 in every cycle that does not follow such an error. The NCO
adds ``corr_o`` in cycle *u*\ +1, so ``remainder_q`` changes in cycle *u*\ +2.
The correction leaves the loop filter after one stage and the integral path
after two.

Frequency detector
~~~~~~~~~~~~~~~~~~

``rho`` is the time from the last used crossing of the same direction to the
current crossing, measured in NCO bits, minus its value rounded to the nearest
whole number of bits, expressed in samples. A falling crossing is therefore
measured against the falling crossing before it, which spans two runs. A DC
error at the slicer moves rising and falling crossings in opposite directions,
and the offset loop can leave such an error during acquisition. A residual
taken between crossings of opposite direction would carry twice that shift with
alternating sign, and together with the noise of two crossing errors it would
often pass half a bit and wrap, which adds or removes four samples. Between
crossings of the same direction the shift cancels. The rounding is done against
the period ``P`` and not against the nominal 4 samples. Otherwise every
residual whose crossing errors fall on different sides of a grid point would
carry an extra ``P - 4`` samples, which at 2 % offset is about 0.08 sample and
keeps the window mean from settling. The residuals of each direction sum to the
phase drift between the first and last crossing of that direction in the
window, so the sum over a window of ``W = 2^fd_win_shift`` strobes is about
twice the phase drift of the window. It does not depend on the signal amplitude
or offset and can run alongside the gain and offset loops.

In ``PULL_IN`` without a hold, every strobe counts towards the window. Every
residual that joins ``sum_q`` is counted in ``n``, and also in ``x`` when it
lies off the grid (``rho <= -T_grid`` or ``rho >= T_grid``, with
``T_grid = fd_grid_thr * 2^14``). Both counts are 16 bits and saturate. The strobe that
completes the window closes it in that cycle:

.. code-block:: text

   v          = sum_q >>> (fd_win_shift + 1)
   clean      = max(1, W >> 4) <= n <= (W >> 2) + (W >> 3)  and  x <= (n >> 1)
   fd_step_q <= clamp(v, -2^20, 2^20 - 1)
   fd_good_q <= clean  and  popcount(hist_q) >= 3  and  -T_fd < v < T_fd
                T_fd = fd_lock_thr * 2^8 at 4x, fd_lock_thr * 2^9 at 8x
   hist_q    <= {hist_q[2:0], clean}
   sum_q     <= rho of this cycle (or 0), a new window starts
   n, x      <= counts of the rho of this cycle alone (0 or 1 each)

In the next cycle the window is applied to the frequency register, which must
stay inside the pull-in range:

.. code-block:: text

   s      = acc_q + fd_step_q * 2^12
   acc_q <= s   when -2^30 <= s <= 2^30, else 0

and the state becomes ``ACQUIRE`` when ``fd_good_q`` is set. ``fd_lock_thr``
is therefore the residual frequency error in units of 2^-13 sample per bit at
4x and 2^-12 sample per bit at 8x. The mode is ``lanes_i.mode`` of the cycle
that closes the window.
The window counter, ``n``, ``x``, ``sum_q`` and ``hist_q`` (4 bits, the clean
flags of the last four windows, newest in bit 0) are cleared outside
``PULL_IN``. Every window applies its mean, whether it is clean or not.

The pull-in range of plus or minus 2^18 NCO LSB (0.125 sample per bit,
3.125 %) covers the 2 % offset of the specification with margin. A step that
would leave it restarts the pull-in from the nominal period instead of stopping
at the edge. On noise the window means walk the register to the period clamp
(6.25 %) when nothing limits them. Held at the edge of the range, the register
would start a signal that follows noise up to 5.125 % from its frequency, where
the residual of a pair of long runs can pass half a bit and the detector then
often measures the wrong sign. In the unit testbench stimulus of noise followed
by a read-back at 2 % offset, the bit-true model locked 255 to 330 bits after
the noise with the restart and about 1,800 bits after it with the register
held at the edge. The range does not apply in ``ACQUIRE`` and ``TRACK``.

Frequency lock is thus declared at the close of a clean window whose mean lies
inside ``T_fd`` when at least three of the four windows before it are clean. A
clean window has at least one used crossing per 16 bits, at most three per 8
bits, and no more than half of its residuals off the grid. The mean test alone cannot tell noise
from data, because the crossings of a noise-only input fall anywhere on the bit
grid and the residual sum of a window is a random walk through zero. The count
test tells them apart when the noise that reaches the detector is wide-band.
Data with a minimum run of three bits gives about 14 used crossings per 64-bit
window. Noise through a pass-through pre-equalizer gave 63 per window
(standard deviation 6) on the bit-true chain, about half of its residuals lie
off the grid, and none of 183 windows was clean. The top-level testbench with
its AFE model gives about 60. Noise shaped by the pre-equalizer that the
acquisition tests load for their channel is narrower. On the bit-true chain it
gave about 19 crossings per window and five of the first eight windows were
clean, so the count test does not guard against lock on such noise. The
history makes frequency lock take at least four windows (256 bits with the
default window), which the acquisition budget of the calibration sequencer
allows. One unclean window among the four before is tolerated, because near
the right frequency at 8x and 26 dB a single window can hold one off-grid
residual too many (7 of 13). A test that needed four clean windows in a row
would restart on such a window and delay frequency lock by up to four windows,
enough to push the phase step of ``top4/acq_cal_phase_8x_seed162`` past the
acquisition budget.

Like the phase lock threshold, ``T_fd`` must sit above the spread of the
window mean and not at the wanted frequency accuracy. The residuals of one
direction in a window sum to the difference of its last and first crossing
errors, except where a residual wraps past half a bit. Near the right
frequency the mean of a 64-bit window has a standard deviation of about 0.0025
sample per bit at 30 dB SNR, 0.007 at 20 dB and 0.025 at 16 dB, on the
bit-true chain at minimum run three, where all windows were clean at 30 and
20 dB and 94 % at 16 dB. The window that declares lock also applies its own
mean, so the frequency error handed to ``ACQUIRE`` is that scatter whatever
the threshold, and the integral path removes it. The default of 128 (0.0156
sample per bit, 0.4 %, at 4x) lets nearly every clean window near the right
frequency declare lock at the nominal SNR.

The 8x lanes of the pass-through bank carry the noise of the whole AFE band,
and an edge often crosses zero two or three times. The crossing errors then
spread by about half a sample at 26 dB. A window shares its first crossing of
each direction with the last of the window before, which has already set the
frequency, so near the right frequency the means of successive windows
alternate in sign and scatter by about 0.3 % of the bit rate. With the 4x
threshold the lock test at 8x failed for up to four windows in a row while the
window means swung between +0.6 % and -0.6 %, and frequency lock came at bit
508 of the sequencer's count instead of 255 (the stimulus of
``top4/acq_cal_phase_8x`` at seed 3, beam 3, replayed by the bit-true model). The doubled threshold of 8x
(0.8 %) let every beam of the replays at +1.14 % (seeds 2, 3 and 7) lock at
the fourth window. Lock on noise is kept out by the count test, not by the
mean.

Frequency estimate
~~~~~~~~~~~~~~~~~~

The loop coasts on a frequency measured from its own strobes. Over a span of
``2^s`` strobes the NCO advances by the sum of its periods and of every
correction it applied, which is the time from the first strobe of the span to
the strobe after its last. Every proportional correction is part of that time,
so the estimate is not biased by the proportional path. The time less 4.0
samples per strobe, shifted right by ``s``, is the mean frequency in the format
of ``acc_q``. Its error is the difference of the phase errors at the two ends
divided by the span. With the default span of 2^13 strobes a difference of 0.5
sample gives 6e-5 sample per bit (1.5e-5 of the frequency), well inside the 4e-5
that a 5,000-bit coast allows.

The estimator works one cycle behind the NCO. In cycle *k*\ +1 it takes from
registered copies the lane count ``L`` of the word of cycle *k* (0 when it is
not valid), ``strobe_i.valid`` (``strobe``), ``remainder_i`` (``r``) and the
hold ``h`` of cycle *k*. Its registers are the origin flag ``origin_q``, the
strobe count ``count_q`` (16 bits), the span exponent ``span_q`` (4 bits), the
phase register ``phase_q`` (38 bits, signed, NCO LSB) and the age ``age_q`` (7
bits). In cycle *k*\ +1:

.. code-block:: text

   if h:
       origin_q <= 1
   elif strobe and origin_q:
       phase_q <= L*2^21 - 2^23 - r,  count_q <= 1,  origin_q <= 0
   elif strobe and count_q == 2^span_q:
       dev_q <= phase_q + r,  dev_shift_q <= span_q,  dev_valid_q <= 1
       if span_q < favg_shift:
           span_q <= span_q + 1,  count_q <= count_q + 1
           phase_q <= phase_q + L*2^21 - 2^23
       else:
           span_q <= favg_shift,  count_q <= 1
           phase_q <= L*2^21 - 2^23 - r
   elif strobe:
       count_q <= count_q + 1,  phase_q <= phase_q + L*2^21 - 2^23
   elif not origin_q:
       phase_q <= phase_q + L*2^21
   if strobe and not h:
       age_q <= min(age_q + 1, 64)

``dev_valid_q`` is 0 after every other cycle. ``dev_q`` is the time from the
origin strobe to the strobe that ends the span, less 4.0 samples for each of the
``2^span_q`` strobes in between, counting the origin. In every cycle in which
``dev_valid_q`` is set, whatever the hold:

.. code-block:: text

   est_q      <= clamp((dev_q * 2^12) >>> dev_shift_q, -2^31, 2^31 - 1)
   est_prev_q <= est_q
   age_q      <= 0

This ``age_q`` takes precedence over the strobe count in the same cycle.
``est_q`` and ``est_prev_q`` are 32 bits, signed, in the format of ``acc_q``.

After a lock restart the first span is ``2^min(6, favg_shift)`` strobes. Each
span end with ``span_q`` below ``favg_shift`` keeps the origin and doubles the
span, so the estimate always covers every strobe since the restart, up to
``2^favg_shift`` strobes. Later spans follow each other with
``2^favg_shift`` strobes each. Before the first span ends, ``est_q`` holds the
frequency register at the restart. A dropout at 3,000 bits after lock therefore
coasts on a span of 2,048 strobes. A hold abandons the span in progress, and
the first strobe without a hold becomes a new origin with the same ``span_q``.

The coast value is ``est_q`` when ``age_q`` is 64 and ``est_prev_q`` otherwise.
An estimate younger than 64 strobes can include the detection delay of a
dropout, in which the loop ran open on bad samples. ``est_prev_q`` always ended
at least one span earlier.

A clear (reset, flush or ``timing_en`` low) sets ``est_q``, ``est_prev_q``,
``phase_q``, ``count_q``, ``age_q`` and ``dev_valid_q`` to 0 and ``origin_q``
to 1. A flush or ``timing_en`` low sets ``span_q`` to ``min(6, favg_shift)``.
Reset sets it to 6, because a reset value cannot depend on a setting, and with
the default ``favg_shift`` of 13 the two agree. A lock restart happens in the first
cycle in which ``freq_lock`` or ``phase_lock`` reads 1 after reading 0. It sets
``est_q`` and ``est_prev_q`` to ``acc_q`` of that cycle and the other estimator
registers as a clear does. An average restart (see Head frequency aiding)
acts on the estimator in the same way. In a cycle with a clear or a restart nothing else in
the estimator changes, so the copies of the previous cycle and a result due in
that cycle are dropped. The copy of a cycle with a clear carries no strobe. The
copies of a restart cycle are used in the next cycle.

Holds and coasting
~~~~~~~~~~~~~~~~~~

The loop hold of a cycle is ``hold_i.settle`` or ``hold_i.defect`` or
``tail_q`` not 0. The tail counter ``tail_q`` (7 bits) is set to 32 at 4x and
64 at 8x (``lanes_i.mode`` of the cycle) in every cycle in which
``hold_i.defect`` is high, and otherwise counts down to 0. Reset and a clear
set it to 0. A defect hold therefore lasts 16 nominal bits longer than the
defect flag. The dropout flag can fall for a block or two inside a deep
dropout, and a loop that runs on those samples can walk its phase by a whole
bit over a long dropout.

During a hold the correction is 0, and the lock counter, the state, the window
and the estimator spans are frozen. In ``ACQUIRE`` and ``TRACK`` the frequency
register loads the coast value in the first cycle of a hold (high, and low in
the previous cycle). It keeps that value for the rest of the hold, and the loop
resumes from it when the hold ends. In ``PULL_IN`` a hold leaves ``acc_q`` as
it is. ``status_o.coasting`` is the hold of the previous cycle.

``acc_q`` takes the first matching rule of each cycle, in this order:

#. flush, reset or ``timing_en`` low: 0
#. return: unchanged, or 0 when ``acc_q`` lies outside the pull-in range
#. load: ``hf_i.freq``
#. lock restart: unchanged
#. start of a hold in ``ACQUIRE`` or ``TRACK``: the coast value, or ``acc_q``
   in a cycle with an average restart
#. hold: unchanged
#. shared pull-in: ``hf_i.shared``, or 0 when it lies outside the pull-in range
#. window close of the previous cycle: ``fd_step_q``, with the pull-in restart
#. integral update: ``inc_q``, limited by the window clamp

A hold that starts in the cycle of a lock restart therefore coasts on the
frequency register. A load never meets a hold, and it meets a lock restart
only when the update after an entry to ``TRACK`` leaves it at the window's
edge (see Window clamp). Rules 2, 3, 7 and the clamp belong to head frequency
aiding and never act while ``hf_i`` is all zero.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``freq``
     - ``acc_q >>> 12`` (= ``freq_o``, register FREQ)
   * - ``freq_avg``
     - ``est_q >>> 12`` (register FREQ_AVG)
   * - ``freq_lock``
     - state is ``ACQUIRE`` or ``TRACK``
   * - ``phase_lock``
     - state is ``TRACK``
   * - ``coasting``
     - hold in the previous cycle

Head frequency aiding
---------------------

In ``nrc_rdc4`` the head frequency unit (see *Head frequency*) drives ``hf_i``
of every beam from its own registers and reads ``hf_o``. The loop uses
``hf_i`` in the cycle it arrives, and every decision below is taken in that
cycle from ``hf_i``, the loop hold, the clear and the registers of the loop.
While ``hf_i`` is all zero the loop behaves exactly as described in the
sections above. ``nrc_rdc1`` ties ``hf_i`` to zero.

.. list-table:: ``hf_aid_t`` (``hf_i``)
   :header-rows: 1
   :widths: 18 82

   * - field
     - use in the cycle it is seen
   * - ``aid``, ``valid``
     - the beam is aided when both are set: loads and the window clamp act
   * - ``member``
     - the beam follows the shared integrator while it is in ``PULL_IN``
   * - ``restart``
     - one-cycle order to return to ``PULL_IN``
   * - ``freq``
     - H, the value of a load (``ACC_W`` bits, format of ``acc_q``)
   * - ``low``, ``high``
     - window bounds of the clamp, format of ``acc_q``
   * - ``shared``
     - shared integrator S, copied by a member
   * - ``pull``, ``start``, ``block``, ``window``
     - the phasor sums run while ``pull`` is set, ``start`` empties them,
       and ``block`` and ``window`` are b (3 bits) and w (4 bits) of the shot

.. list-table:: ``hf_beam_t`` (``hf_o``)
   :header-rows: 1
   :widths: 18 82

   * - field
     - value in a cycle
   * - ``pull_in``
     - the state is ``PULL_IN``, without a loop hold and without a clear
   * - ``held``
     - the loop hold of the cycle (defect, settling hold or defect tail)
   * - ``at_edge``
     - ``at_edge_q``
   * - ``state``
     - the loop state
   * - ``result``
     - ``fd_apply_q`` and ``pull_in`` (a window result of the previous cycle's
       close, taken in this cycle)
   * - ``result_good``
     - ``fd_good_q`` and ``pull_in``
   * - ``step``
     - ``fd_step_q`` when ``result`` is set, else 0
   * - ``acc``
     - ``acc_q``
   * - ``phasor``, ``phasor_re``, ``phasor_im``
     - a member window's product sum, a one-cycle pulse with two 33-bit
       signed values, registers of the phasor sums

Only ``pull_in``, ``held``, ``result`` and ``result_good`` depend on the
inputs of the cycle (the holds, ``flush_i`` and ``timing_en``). The other
fields are registers of the loop. A window result on ``hf_o`` is the one that
the loop applies to its own integrator in the same cycle, unless the beam is a
member.

Orders of a cycle
~~~~~~~~~~~~~~~~~

With ``clear`` the flush or ``timing_en`` low and ``hold`` the loop hold of the
cycle, the orders of a cycle are:

.. code-block:: text

   aided   = hf_i.aid and hf_i.valid
   return  = not clear and not hold and (hf_i.restart or pending_q)
   exit    = state is TRACK and a phase update that leaves TRACK
   load    = aided and not clear and not hold and not return
             and (state is PULL_IN or exit)
   member  = hf_i.member and state is PULL_IN and not clear and not hold
             and not return and not load
   pending_q <= not clear and hold and (hf_i.restart or pending_q)

A phase update is the second loop-filter stage of an error in ``ACQUIRE`` or
``TRACK`` without a hold, as under Pipeline. ``exit`` is the update that takes
the lock counter of ``TRACK`` to 0.

*Return.* A return sets the state to ``PULL_IN`` and the lock counter to 0 from
any state, ``TRACK`` included, and it takes precedence over every other state
change of the cycle. The integral update of that cycle is dropped. ``acc_q``
keeps its value unless it lies outside the pull-in range (``|acc_q| > 2^30``),
where it is set to 0 as a window step out of the range is. A return in
``PULL_IN`` keeps the window running. A ``restart`` seen in a hold is kept in
``pending_q`` and acts in the first cycle without a hold. A clear drops it.

*Load.* A load writes ``hf_i.freq`` into ``acc_q``. In ``PULL_IN`` it also moves
the state to ``ACQUIRE``, whatever the window and ``fd_en`` give, so the first
cycle of ``ACQUIRE`` is a lock restart that starts the slow average from H.
At the exit from ``TRACK`` it replaces the integral update of that error, and
the state becomes ``ACQUIRE`` as usual. A beam that resumes from a hold in
``ACQUIRE`` or ``TRACK`` is never loaded, because neither condition can hold in
the first cycle after a hold without a new exit.

*Shared pull-in.* A member writes ``hf_i.shared`` into ``acc_q`` in every cycle,
or 0 when the value lies outside the pull-in range. Its own window results are
not applied, and a window that passes the lock test does not end ``PULL_IN``.
They still appear on ``hf_o``, where the head frequency unit ignores them.
S is moved by the phasor sums, whose rules are given in *Head frequency*,
section Phasor pull-in, and the beam leaves ``PULL_IN`` by a load once H is
valid. ``fd_en`` low still ends ``PULL_IN`` as
for any beam.

Window clamp
~~~~~~~~~~~~

An integral update applied to ``acc_q`` (rule 9 under Holds and coasting) of an
aided beam is limited to the window:

.. code-block:: text

   s        = acc_q + inc_q                        (exact)
   high_hit = aided and s > hf_i.high
   low_hit  = aided and not high_hit and s < hf_i.low
   acc_q   <= hf_i.high  when high_hit
              hf_i.low   when low_hit
              clamp(s, -2^31, 2^31 - 1) otherwise

The update is limited when ``high_hit`` or ``low_hit`` is set, and the clamp
moves the integrator when it is limited and the bound it takes differs from
``acc_q``. The comparisons are ``hf_i.high - acc_q - inc_q < 0`` and
``acc_q + inc_q - hf_i.low < 0``, formed beside the sum in the same stage.
Nothing else is limited. The coast value, a load, the copy of S and the window
steps of ``PULL_IN`` go into ``acc_q`` unchanged, and an integral update that a
lock restart or a return drops is not limited.

``at_edge_q`` is set by a limited update and cleared by an applied update that
is not limited. A clear, a return and a load clear it, and every other cycle
keeps it. It is therefore 0 in ``PULL_IN``, and it keeps its value through a
hold.

A loop at the edge of its window cannot follow its track, and its strobes
drift against the bits. Every phase update with ``at_edge_q`` set therefore
fails the lock test, whatever its error. In ``TRACK`` the first such update is
an exit (the counter takes 0, and an aided beam is loaded with H), and in
``ACQUIRE`` the counter falls by 2, so the loop cannot enter ``TRACK`` while
the window holds it. Phase lock stays low and the reacquisition span of the
beam stays open for as long as the window holds the loop. The edge is reached
in ``TRACK`` only when the track drifts slowly out of the window. A rate step
beyond the window takes the loop out of ``TRACK`` through its phase errors,
and the load at that exit puts it back in the middle of the window, where the
acquisition gains carry it to the edge.

Average restart
~~~~~~~~~~~~~~~

A load and a clamp that moves the integrator set ``avg_restart_q`` for the next
cycle. There it restarts the slow frequency average exactly as a lock restart
does (``est_q`` and ``est_prev_q`` take ``acc_q``, which holds the new value),
but ``acc_q`` follows its rules as in any other cycle. A hold that starts in
that cycle coasts on ``acc_q``. An exit from ``PULL_IN`` restarts the average
through the lock restart of the first ``ACQUIRE`` cycle.

Settled entry to TRACK
----------------------

In ``ACQUIRE`` the loop judges whether its integrator has stopped moving over
the last ``2^n`` phase updates, with ``n = max(settle_shift, 2)``. It counts
the updates in parts of ``2^(n-2)``, keeps the integrator of the last four part
ends, and at the end of each part compares the integrator with its value four
parts back:

.. code-block:: text

   settled = |acc_q - origin_q[pointer_q]| <= settle_thr * 2^20

The unit of ``settle_thr`` is 256 NCO LSB, as for the window of the head
frequency unit. It must fit the integral gain of ``ACQUIRE``, which moves the
integrator by ``(e * 2^12) >>> ki_acq_shift`` per update, 2,048 NCO LSB for
an error of half a sample at the reset gain. The errors of a locked loop are
anticorrelated under the proportional path, so its integrator wanders by a
few thousand NCO LSB over 64 updates, and a threshold must lie above that.

The span is judged at every quarter, so a loop that has stayed settled for a
whole span is found settled within a quarter span more, wherever the pull from
the end of ``PULL_IN`` ended. This keeps the phase step of the calibration
sequencer within its budget.

With ``settle_en`` set, the update that would take the lock counter to 31
enters ``TRACK`` only when ``settled_q`` is set. Otherwise the counter takes
30 and waits there, and each further passing error tests again. With
``settle_en`` clear the test has no effect.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - register
     - width
     - meaning
   * - ``settle_count_q``
     - 15
     - phase updates in the current part
   * - ``origin_q``
     - 4 x 32, signed
     - ``acc_q`` at the end of each of the last four parts
   * - ``pointer_q``
     - 2
     - entry of ``origin_q`` written next, which holds the oldest value
   * - ``filled_q``
     - 3
     - entries written since the last restart, at most 4
   * - ``settled_q``
     - 1
     - result of the last test
   * - ``mark_q``, ``test_q``
     - 1, 1
     - write ``origin_q`` (and test) in this cycle

The span restarts in every cycle with a clear, and in every cycle without a
hold in which the state is not ``ACQUIRE`` or a clamp moves the integrator. A
restart sets ``settle_count_q``, ``filled_q`` and ``settled_q`` to 0 and
``mark_q`` to 1. Otherwise a phase update counts. When ``settle_count_q`` has
reached ``2^(n-2) - 1`` or more, that update ends the part: the count becomes
0 and ``mark_q`` and ``test_q`` are set for the next cycle. ``mark_q`` and
``test_q`` are 0 after every other cycle. In a cycle with ``mark_q`` set,
entry ``pointer_q`` of ``origin_q`` takes ``acc_q`` and ``pointer_q`` moves on
by one. If ``filled_q`` is below 4 it counts up, and otherwise, with
``test_q`` set, ``settled_q`` takes the comparison of ``acc_q`` with the old
value of that entry. A restart in that cycle clears ``settled_q`` and
``filled_q`` instead.

The first cycle of ``ACQUIRE`` therefore writes the value with which the state
was entered (a window step, H or the integrator at the exit from ``TRACK``),
and the first test comes ``2^n`` updates later. The test of a part uses
``acc_q`` after the update that ended it, and an entry in the cycle after that
update still sees the result of the test before. The comparison is the sign of
two three-input sums, ``acc_q + ~origin - thr`` and ``origin + ~acc_q - thr``,
which are both negative exactly when the change lies within ``thr``. In a hold
only a ``mark_q`` of the previous cycle acts, and the count does not move.

Latency
-------

The NCO phase is ``remainder_q + carry_q``, and the observation point of the
timing loop latency is this pair together with ``mu``. A negative correction
that takes ``s`` below zero leaves ``remainder_q`` at 0 and shows first in
``carry_q``, and ``remainder_q`` follows one cycle later. ``carry_q`` is
therefore part of the observation point (a testbench reads it inside
``nrc_nco``).

A crossing is judged in the cycle of its later sample. A sample on ``lanes_i``
in cycle *t* that is one of the two samples of a used crossing changes the NCO
phase in cycle *t*\ +4 when it is the later sample or both samples lie in one
word, and in cycle *t*\ +5 when it is the earlier sample of a crossing that
spans two words (``prev`` in the next word). From the ADC port this is 10 and
11 cycles. The timing loop latency is therefore at most 11 cycles in both modes
and at every strobe alignment (``TIMING_LOOP_LATENCY``, limit 12).

A sample that is not next to a crossing moves the loop only where changing it
creates a crossing. A single sample of the opposite sign inside a run creates
two crossings one sample apart. In lane 0 of a 4x word both lie in one word
and are dropped. In lane 1 at 4x and at 8x they fall in two words, and the
first is used while the second is dropped as a glitch. A latency measurement must
therefore perturb a sample next to a crossing, and in the pass-through
configuration of the pre-equalizer a lane 0 sample inside a run changes
nothing.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
     - register
   * - ADC input register (``nrc_beam``)
     - 1
     -
   * - pre-equalizer
     - 5
     - ``lanes_o``
   * - phase detector, crossing comparisons and grid sums
     - 1
     - comparator signs, ``tau`` parts
   * - phase detector, grid selection
     - 1
     - ``pd_error_q``
   * - loop filter, shift and gating
     - 1
     - ``corr_o``
   * - NCO update
     - 1
     - ``remainder_q``, ``carry_q``
   * - crossing across a word boundary
     - 1
     -
   * - total
     - 11
     -

The frequency path is slower. ``acc_q`` reaches ``period_q`` one cycle after it
changes.

Reset and flush
---------------

Reset and ``flush_i`` set ``remainder_q`` and ``carry_q`` to 0 (the first valid
word strobes at 0), clear the interpolator history and pipeline, and return
the loop to ``PULL_IN`` with ``acc_q``, ``sum_q``, the counters and
``corr_o`` at 0 and the estimator cleared as described under Frequency
estimate. Both also set ``period_q`` to 4.0 samples, so the first word after a
flush is judged against the nominal period. ``timing_en`` low acts on the loop
as a flush held for as long as it is low.

Register defaults
-----------------

.. list-table::
   :header-rows: 1

   * - field
     - default
     - unit
   * - ``timing_en``, ``fd_en``
     - 1, 1
     -
   * - ``exp_phase``
     - 0
     - 1/256 bit (128 for a 5-tap target)
   * - ``pd_amp_thr``
     - 4
     - pre-equalized LSB (swing ``|a - b|``)
   * - ``kp_acq_shift``, ``kp_trk_shift``
     - 2, 5
     -
   * - ``ki_acq_shift``, ``ki_trk_shift``
     - 9, 12
     -
   * - ``fd_win_shift``
     - 6
     - 64 bits
   * - ``fd_lock_thr``
     - 128
     - 2^-13 sample per bit at 4x, 2^-12 at 8x
   * - ``ph_lock_thr``
     - 128
     - 2^-7 sample
   * - ``favg_shift``
     - 13
     - longest estimate span, 2^m strobes
   * - ``ph_exit_thr``, ``fd_grid_thr``
     - 128, 128
     - 2^-7 sample
   * - ``ph_exit_shift``
     - 5
     - ceiling of the lock counter in ``TRACK``, 2^m - 1

Assertions
----------

The modules check that no strobe cycle ends with ``s < 0`` (two strobes in one
word) while ``carry_q`` is at least -0.5 samples, that ``s`` stays below 8
samples so ``remainder_q`` never wraps, that the remainder and carry together
keep ``s`` (nothing is lost), that ``mu`` and ``base`` are known at every
strobe, that the applied correction stays inside the clamp, and that ``freq_o``
stays in its range. The loop checks that ``acc_q`` does not change in a hold
after the cycle in which the hold started, or in any cycle of a hold in
``PULL_IN``, that the first cycle of a hold in ``ACQUIRE`` or ``TRACK`` loads
the coast value, that ``est_q`` changes only on a span result, a restart or a
clear, that ``count_q`` never passes ``2^span_q``, and that ``acc_q`` stays
inside the pull-in range in ``PULL_IN``.

For the loop state it checks that the state and ``lock_count_q`` do not change
in a hold, nor the window, ``n``, ``x`` and ``hist_q`` of a hold in
``PULL_IN``. ``lock_count_q`` reads 0 in ``PULL_IN``, 0 to 30 in ``ACQUIRE``
and 1 or more in ``TRACK``, and a rising counter never passes the ceiling of
its state, except on the update that enters ``TRACK``. A counter left above a
lowered ceiling is therefore legal in ``TRACK``. ``TRACK`` is entered only with
the counter loaded with ``C`` and left only with it at 0. From a counter of ``c``, a run of passing errors in ``ACQUIRE`` enters
``TRACK`` on its (31 - ``c``)-th error, and a run of failing errors in
``TRACK`` leaves it on its ``ceil(c/2)``-th error, at most 512, or on the
first update with ``at_edge_q`` set. Holds between the errors of a run do not
break it. With the settle test on, a run that
reaches 30 unsettled waits there, and it enters ``TRACK`` on its first passing
error after ``settled_q`` is set.

For head frequency aiding the modules check that no load, copy of S, return or
limited update happens in a hold, that a loop held in ``PULL_IN`` keeps its
integrator and state and offers no window result, that a load or a moving limit
comes only with ``aid`` and ``valid`` set, that a return ordered in a hold is
kept until the hold ends and then leaves the loop in ``PULL_IN``, that a load
writes ``hf_i.freq`` and restarts the average, that an aided update with
``low <= high`` leaves ``acc_q`` inside the window, that ``at_edge_q`` is 0 in
``PULL_IN``, that ``TRACK`` is entered only settled when ``settle_en`` is set
and never with ``at_edge_q`` set, that an update in ``TRACK`` with
``at_edge_q`` set leaves it with the counter at 0, that the counter waits at
30, and that the settle count does not move in a hold and its result changes
only in the first cycle of one.

Test plan
---------

The unit testbench (``dv/unit/timing``) drives the ports of ``nrc_timing``
alone, including ``remainder_i``, ``strobe_i`` and ``hf_i``, and compares
``freq_o``, ``corr_o``, ``status_o``, ``phase_error_o`` and every field of
``hf_o`` in every cycle with the bit-true timing model. In the tests of the
first release ``hf_i`` is zero and ``settle_en`` is clear. The script ``dv/unit/timing/timing_model.py`` writes the stimulus
of each test and runs the model on it. The remainder follows the NCO of the
model unless a test sets it, and the strobe flag, ``base`` and ``mu`` are
formed from it as the NCO forms them. Every run starts with a reset from random
initial state. The expected outputs also carry the model's lock counter, which
is no port, and the testbench uses it only to judge whether the stimulus
reached the cases of its test.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``first_word``, ``first_word_flush``
     - 160 resets, or 160 flushes, after random traffic, each followed by words
       with a qualified sign change from the first cycle on and random
       remainders in the first three cycles, with random settings
   * - ``random``
     - 30,000 cycles at 4x (45,000 at 8x) of random lanes with gaps, holds,
       settling holds, flushes, resets, ``timing_en`` low, random remainders
       and random settings, every ``TIM_TRACK`` field included and
       ``ph_exit_shift`` also outside 5 to 10. Spans of read-back with
       settings near the defaults let the loop reach ``TRACK``, where the
       ceiling and exit threshold alone change often. Holds are low in the
       cycles that clear the loop, where the order of the two is not stated.
       The run fails unless a ceiling is lowered below the counter in
       ``TRACK`` and the loop leaves ``TRACK`` after the counter passed 31.
       Two more seeds run at each rate. On the second of them
       ``status_o.phase_lock`` differs when the ceiling is taken in the first
       stage rather than the second, because ``ph_exit_shift`` changes
       between the two stages of an update in ``TRACK``. On the first seed
       only the lock counter differs, which the testbench does not compare.
   * - ``reset_span``
     - resets with ``favg_shift`` 3 to 5 and holds right after some of them,
       so that the span of 6 set by the reset ends above ``favg_shift``
   * - ``track``
     - a run-length-limited read-back at +2 % or -2 % through pull-in,
       ``ACQUIRE`` and ``TRACK``, with a defect hold and a settling hold
   * - ``track_level``
     - the read-back of ``track`` with a DC level of a quarter of its
       amplitude added, so that rising and falling crossings lie apart
   * - ``noise``
     - wide-band noise that walks the frequency register out of the pull-in
       range, followed by the read-back of ``track`` at -2 %
   * - ``glitch``
     - the read-back of ``track`` in which 15 % of the crossings are followed
       by a sample of the opposite sign, so that crossings come one sample
       apart inside words and across word boundaries. The run fails unless the
       model drops at least 100 such crossings and ends in ``TRACK``
   * - ``track_exit``
     - the read-back of ``track`` with ``ph_exit_thr`` 150 and a ceiling of
       255, which after lock steps to a frequency 8 % away, so that the
       counter, loaded with the ceiling on entry, falls to 0 and the loop
       leaves ``TRACK``
   * - ``track_entry``
     - the read-back of ``track`` with a ceiling of 1,023 at 4x and 127 at
       8x, which 40 cycles after the entry to ``TRACK`` steps to a frequency
       8 % away for 600 bits. The counter falls by more than 31 and the loop
       stays in ``TRACK``, where a counter entered at 31 would leave it. The
       run fails unless the model enters ``TRACK`` at a ceiling above 31 and
       its counter later falls 32 or more below its peak in ``TRACK``
   * - ``grid_edge``
     - 24 episodes after a reset, each of seven windows of runs of four bits
       with the remainder set in every cycle, so that the residuals of each
       crossing direction alternate between exactly ``+d`` and ``-d``, with a
       random ``fd_grid_thr`` (up to 127 at 8x) and ``fd_win_shift`` of 4 to
       6. ``d`` is ``T_grid`` in every second episode, where every residual is
       off the grid, and ``T_grid - 1`` in the others, where none is. The run
       fails unless the model takes at least four residuals on each edge in
       every episode and leaves ``PULL_IN`` in every episode inside the grid
   * - ``unclean_window``
     - 8 episodes after a reset of the runs of ``grid_edge`` with ``fd_grid_thr``
       of 16 to 48, ``fd_lock_thr`` 255 and ``fd_win_shift`` of 4 to 6, in
       which every residual of the third window lies off the grid and none of
       the others does. The run fails unless, by the clean test recomputed from
       the model's counts, the third window alone of the first five is
       unclean, and the model declares frequency lock with the fifth window
   * - ``settle``
     - four episodes of the read-back of ``track`` with ``settle_en`` set,
       random ``settle_shift`` (0 and 1 included) and ``settle_thr`` of 1 to
       6 or 255, with a defect hold. The run fails unless the model waits at
       30 at least once and ends blocks both settled and unsettled
   * - ``settle_entry``
     - four episodes after resets of the read-back of ``track`` at +2 % and
       -2 %, with ``settle_en`` set, ``settle_shift`` 6 and ``settle_thr``
       64. The run fails unless the model enters ``TRACK`` within 600 bits of
       its entry to ``ACQUIRE`` in every episode
   * - ``load``
     - the read-back with H within 0.05 % of the bit rate and a window of
       0.4 %, a defect hold in ``TRACK``, and a step of 1.2 % beyond the
       window that the clamp holds at its edge until the loop leaves
       ``TRACK``. The run fails unless the model loads in ``PULL_IN`` and at
       the exit, and the clamp limits 20 updates and moves the integrator
   * - ``edge``
     - H on the bit rate with a window of 0.4 %, and a drift of the read-back
       by 0.6 % over 3,000 bits that ``TRACK`` follows to the window's edge.
       The run fails unless the model leaves ``TRACK`` at the edge and is loaded
       there, and stays out of ``TRACK`` from 2,000 bits after the drift ends
       until the read-back returns to its rate 1,000 bits later
   * - ``clamp``
     - H 0.25 % off with a window of 0.1 %, which steps towards the bit rate
       by a quarter of its error 16 times and then opens to 0.4 %, with a
       defect hold and a random ``settle_en``. The run fails unless the clamp
       limits 50 updates and moves the integrator 5 times
   * - ``member``
     - a one-beam head frequency unit in the stimulus script: shared pull-in
       with a hold, a provisional H from the beam's own locked window and its
       load, a return in ``TRACK``, two returns during a defect hold, and a
       drop of H with a return to shared pull-in. The run fails unless the
       beam is a member for 200 cycles, is loaded twice and returns three
       times, once after waiting for the end of a hold
   * - ``random_aid``
     - the stimulus of ``random`` with ``hf_i`` from a second random stream:
       bounds on the rate of a read-back span (at least 0.4 % wide), around the
       model's integrator or anywhere in range (swapped in 5 % of the changes)
       and changed less often on read-back spans, random ``aid``, ``valid``
       and ``member``, ``restart`` pulses (more often in holds), and random
       settle fields.
       The run fails unless the model loads 5 times, has a member for 100
       cycles, limits 10 updates, moves the integrator twice, keeps a return
       through a hold and waits for the settle test
