Front-end control (nrc_fe_ctrl)
===============================

The front-end control unit closes the gain and offset loops of one beam and
decides when the beam is in a defect. Peak and bottom trackers on the raw ADC
samples give the envelope and the centre level. The gain loop integrates the
envelope error, taken in dB, into the 8-bit gain code, and the offset loop
integrates the centre level into the 8-bit offset code. Both loops update at a
decimated rate so that the settling of the analog front end sits inside the
loop.

Defects are judged on the input-referred amplitude, which is the measured
amplitude in dB less the gain in dB. The gain loop therefore cannot hide a slow
fade from the detector. The amplitude is measured as the mean magnitude of
the signal averaged over one channel bit, which is robust to noise. A dropout
is flagged when a short-term amplitude falls fast below its smoothed level,
and an off-track when the smoothed level stays low, the centre leaves a window
or the codes drift away from their slow averages. The defect flag drives
``defect_o``, which holds the gain, offset, timing and LMS loops. The codes are
kept in snapshots, and the first cycle of a defect restores the snapshot taken
before the defect began.

Everything below is defined cycle by cycle on the rising edges of ``clk_i``.
A name with the suffix ``_q`` is a register, and its value in a cycle is the
value it took at the edge that opened that cycle. A primed name (``x'``) is
the value the register takes at the edge that closes the cycle. Every
next-state rule reads register values of the current cycle only, unless it
names a ``_d`` signal, which is a combinational value of the current cycle.

Ports
-----

All ports are in the core clock domain. Types are from ``nrc_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 20 50

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``
     - in
     - logic
     - core clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``flush_i``
     - in
     - logic
     - synchronous clear of the loop and detector state
   * - ``cfg_i``
     - in
     - ``fe_cfg_t``
     - settings shared by every beam
   * - ``beam_cfg_i``
     - in
     - ``fe_beam_cfg_t``
     - initial gain and offset codes of this beam
   * - ``mode_i``
     - in
     - ``osr_mode_e``
     - active oversampling mode
   * - ``adc_i``
     - in
     - ``adc_pair_t``
     - two ADC samples from the ADC input register, lane 0 earlier
   * - ``gain_code_o``
     - out
     - logic [7:0]
     - VGA gain code
   * - ``offset_code_o``
     - out
     - logic [7:0]
     - offset DAC code, two's complement
   * - ``defect_o``
     - out
     - logic
     - defect flag and loop hold
   * - ``status_o``
     - out
     - ``fe_status_t``
     - codes, lock and defect status

Notation
--------

All values are integers. ``x >> s`` is an arithmetic shift to the right, which
rounds towards minus infinity on signed values, and ``x << s`` multiplies by
2^s. ``clamp(x, lo, hi)`` limits ``x`` to the closed range. ``|x|`` is the
magnitude. ADC samples, ``offset_code_o``, ``beam_cfg_i.offset_init`` and every
register declared signed are two's complement. Every other field is unsigned.

The mode term ``m`` is 0 when ``mode_i`` is ``MODE_4X`` and 1 when it is
``MODE_8X``. It is read in every cycle, and it doubles every time constant at
8x so that they stay the same in channel bits.

Cycle counter and ticks
~~~~~~~~~~~~~~~~~~~~~~~

``cyc_q`` is a 20-bit counter that adds 1 in every cycle and wraps. Two
periods are derived from it, each a power of two. A period of 2^k cycles has
its first cycle when the low k bits of ``cyc_q`` are all 0, and its last cycle
when they are all 1.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - period
     - length in cycles
     - event
   * - loop update
     - P = 2^(loop_decim + 2 + m)
     - ``tick`` in the last cycle of each period while ``warm_q`` is 1
   * - snapshot
     - S = 2^(snap_shift + 4 + m)
     - ``snap_tick`` in the last cycle of each period

``warm_q`` is 0 after reset and flush and becomes 1 at the end of the first
cycle in which ``cyc_q >> (6 + m)`` is not 0. It stays 1 until the next reset,
flush or restart (see No signal). Every defect flag below is held at 0 while
``warm_q`` is 0, so detection starts 64 cycles (128 at 8x) after a reset or
flush, once the trackers have seen the signal.

The loops do not update before ``warm_q`` is 1 either, because ``tick`` is
gated by it. Before then the trackers may not yet have seen the signal, and an
envelope near 0 would drive the gain code to its maximum within two updates.
The first update after a reset or flush is therefore made in the cycle in
which ``cyc_q`` is 64 + P - 1 (128 + P - 1 at 8x), and the codes keep their
reset or flush values until it. An input that is silent when ``warm_q`` rises
is a dropout from that cycle on (see No signal), so the defect flag rises
before the first update and the codes hold their reset or flush values for as
long as the silence lasts.

Constant table
~~~~~~~~~~~~~~

Amplitudes are converted to dB through one table of 256 entries, in units of
one gain code step (26/256 dB):

   DB[0] = 0, DB[n] = floor(20 log10(n) x 256 / 26 + 0.5) for n = 1 to 255.

DB[255] is 474. The table is the package ``nrc_fe_db_pkg``, which is generated
by ``rtl/fe/gen_db_table.py``.

Trackers
--------

The first stage takes the larger and the smaller sample of the pair, as
signed 8-bit values.

   hi_q' = max(adc_i[0], adc_i[1]), lo_q' = min(adc_i[0], adc_i[1])

The peak and bottom trackers ``peak_q`` and ``bottom_q`` are signed 16-bit
values with 8 fraction bits. Let H = hi_q << 8, L = lo_q << 8,
a = ``attack_shift`` and d = max(``decay_shift``, 3) + m.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - condition
     - next value
   * - H > peak_q
     - peak_q' = peak_q + (H >> a) - (peak_q >> a)
   * - otherwise
     - peak_q' = peak_q - (span_q >> d)
   * - L < bottom_q
     - bottom_q' = bottom_q + (L >> a) - (bottom_q >> a)
   * - otherwise
     - bottom_q' = bottom_q + (span_q >> d)

Both trackers attack towards a new extreme and decay towards each other. The
decay shift is at least 3 because the decay reads the span of the previous
cycle. With 3 or more the span never becomes negative, and both trackers stay
between the extremes of the samples seen, so they never leave their range.

   span_q' = peak_q - bottom_q (unsigned 16-bit, 8 fraction bits)

   sum_q' = peak_q + bottom_q + 128 (signed 18-bit, 8 fraction bits)

The envelope ``env`` = span_q >> 8 is the peak-to-peak amplitude in ADC LSB
(0 to 255). The centre ``centre`` = sum_q >> 8 is the centre level in units of
half an ADC LSB, rounded half up (-256 to 256), which is the unit of the offset
code.

Gain loop
---------

The envelope is converted to dB and compared with the target, both through
the table. The following registers are updated in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - register
     - width
     - next value
   * - ``env_db_q``
     - 9
     - DB[env]
   * - ``target_db_q``
     - 9
     - DB[agc_target]
   * - ``gain_err_q``
     - signed 10
     - target_db_q - env_db_q
   * - ``gain_mag_q``
     - 9
     - \|gain_err_q\|
   * - ``gain_step_q``
     - signed 18
     - (gain_err_q << 8) >> g, with g = ``gain_trk_shift`` when
       ``gain_lock_q`` is 1 and ``gain_acq_shift`` when it is 0

The gain accumulator ``gain_acc_q`` is unsigned 16-bit with 8 fraction bits,
and ``gain_code_o`` = gain_acc_q >> 8. A gain error in table units is the code
change that would correct it, so a shift of 0 corrects the envelope in one
update. The first row that applies sets the next value.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - condition
     - gain_acc_q'
   * - ``flush_i``
     - gain_init << 8
   * - ``gain_en`` = 0
     - gain_init << 8
   * - ``defect_d`` = 1 and ``defect_q`` = 0 (restore)
     - gain_snap_old_q << 8
   * - ``defect_q`` = 1 (hold)
     - gain_acc_q
   * - ``tick``
     - clamp(gain_acc_q + gain_step_q, 0, 65535)
   * - otherwise
     - gain_acc_q

A disabled loop therefore follows ``beam_cfg_i.gain_init``, which gives
firmware direct control of the code. The code shows a change of ``gain_en`` or
of ``gain_init`` one cycle after it, in a hold as well.

Offset loop
-----------

The offset loop works on ``centre``, which is already in offset code units.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - register
     - width
     - next value
   * - ``centre_mag_q``
     - 9
     - \|centre\|
   * - ``offset_step_q``
     - signed 18
     - (centre << 8) >> o, with o = ``offset_trk_shift`` when
       ``offset_lock_q`` is 1 and ``offset_acq_shift`` when it is 0

The offset accumulator ``offset_acc_q`` is signed 16-bit with 8 fraction bits,
and ``offset_code_o`` = offset_acc_q >> 8. Its rows are those of the gain loop
with ``offset_en``, ``offset_init`` and ``offset_snap_old_q``, and the tick
row is

   offset_acc_q' = clamp(offset_acc_q - offset_step_q, -32768, 32767).

A positive centre level lowers the code, and the DAC then moves the signal
down.

Lock indication
~~~~~~~~~~~~~~~

Each loop has a lock bit and a 2-bit count. For the gain loop the in-window
test is ``gain_mag_q`` <= ``lock_window``, and for the offset loop it is
``centre_mag_q`` <= ``lock_window``. The first row that applies sets the next
value.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - next lock and count
   * - ``flush_i``, loop enable 0, or ``disable_d`` (see below)
     - lock 0, count 0
   * - ``defect_d`` = 1 or ``defect_q`` = 1
     - unchanged
   * - ``tick``, and the test disagrees with the lock bit (in window while
       unlocked, or out of window while locked)
     - if count is 3, the lock bit inverts and count becomes 0, else count
       adds 1
   * - ``tick``, and the test agrees with the lock bit
     - count 0
   * - otherwise
     - unchanged

Lock is therefore gained after four consecutive in-window updates and lost
after four consecutive out-of-window updates. The tracking shifts are used
while the loop is locked.

Snapshots and slow averages
---------------------------

Each code has two snapshot registers, ``*_snap_new_q`` and ``*_snap_old_q``
(8 bits, the offset signed). The first row that applies sets their next
values.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - snap_new_q', snap_old_q'
   * - ``flush_i``
     - init code, init code
   * - ``disable_d`` (see below)
     - current code, current code
   * - ``snap_tick`` with ``defect_d`` = 0 and ``defect_q`` = 0
     - current code, snap_new_q
   * - otherwise
     - unchanged

A restore loads the old snapshot, which was taken at least S cycles before the
defect flag rose. S must therefore be longer than the detection delay below,
so that the restored code predates the start of the defect. The default S (64
cycles at 4x, 128 at 8x) is twice the dropout bound.

Each code also has a slow average of its drift quantity. For the offset code
the drift quantity is offset_acc_q. For the gain code it is the sum of the
accumulator and the smoothed input-referred level (see Smoothed level), both
with 8 fraction bits.

   gain_drift = gain_acc_q + (track_avg_q >> 4) (signed 20-bit)

A genuine change of the input level moves the gain code and the smoothed level
by the same number of steps in opposite directions and leaves the sum in
place, so only a gain change that the input level does not explain counts as
drift. The averages ``*_avg_q`` are signed 20-bit with 8 fraction bits, and a
difference register is updated in every cycle.

   gain_diff_q' = gain_drift - gain_avg_q (signed 21-bit)

   gain_dev_q' = min(\|gain_diff_q\| >> 8, 255)

The offset registers follow the same rules with offset_acc_q in place of
gain_drift. The first row that applies sets the next average.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - gain_avg_q'
   * - ``flush_i``
     - gain_init << 8
   * - ``arm_q`` = 0 (see below)
     - gain_drift
   * - ``tick`` with ``defect_d`` = 0 and ``defect_q`` = 0
     - gain_avg_q + (gain_diff_q >> ``slow_avg_shift``)
   * - otherwise
     - gain_avg_q

The average follows the drift quantity exactly while the steered tests are
disarmed, so it starts from the locked value when they are armed.

Defect detection
----------------

Four flags feed the defect decision. Each is a register with hysteresis. A
flag takes the next value 0 in every cycle in which ``warm_q`` is 0 and in a
restart cycle (see No signal), and ``flush_i`` clears it. The no-signal flag
``quiet_q`` follows the same rules.

The two amplitude flags judge a noise-robust amplitude measure rather than the
trackers, because the trackers follow noise peaks. The samples are first
averaged over one channel bit, which removes most of the noise of an
oversampled channel and little of the signal. The mean magnitude of the
averaged signal about the centre is then filtered twice: a short filter for
the dropout test, and a smoothed level for the off-track test, which also
serves as the reference of the dropout test.

The short filter is kept twice, once about the tracked centre and once about
a slow average of it, and the smaller of the two is used. After a long run
the trackers' centre can sit several ADC LSB off, and it stays there while the
trackers decay through a dropout that starts at that moment. The deviation
from a wrong centre reads as signal, so one measure about that centre alone
would flag such a dropout late or let the flag fall inside it. The slow
average hardly moves in a long run. The tracked centre in turn follows a
dropout whose level sits away from the old centre.

Amplitude measure
~~~~~~~~~~~~~~~~~

The following registers are updated in every cycle. ``centre`` is the tracked
centre defined above, in units of half an ADC LSB.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - register
     - width
     - next value
   * - ``pair_q``
     - signed 9
     - hi_q + lo_q
   * - ``pair1_q``, ``pair2_q``, ``pair3_q``
     - signed 9
     - pair_q, pair1_q, pair2_q
   * - ``bit_q``
     - signed 12
     - 2 x (pair_q + pair1_q) at 4x, pair_q + pair1_q + pair2_q + pair3_q at
       8x
   * - ``amp_q``
     - 11
     - min(\|bit_q - 4 x centre\|, 2047)
   * - ``short_q``
     - 15
     - short_q + (((amp_q << 4) - short_q) >> k), with k =
       ``dropout_win_shift`` + 2 + m
   * - ``amp_avg_q``
     - 11
     - min(\|bit_q - (centre_avg_q >> 6)\|, 2047)
   * - ``short_avg_q``
     - 15
     - short_avg_q + (((amp_avg_q << 4) - short_avg_q) >> k)
   * - ``pick_q``
     - 1
     - 1 when short_avg_q < short_q
   * - ``short_log_q``
     - 10
     - LOG(short_avg_q >> 4) when ``pick_q`` is 1, else LOG(short_q >> 4)
   * - ``short_level_q``
     - signed 12
     - short_log_q + 53 - gain_ref_q

``bit_q`` is eight times the mean of the samples of the last channel bit in
both modes, so ``amp_q`` is the deviation of that mean from the centre in
units of 1/8 ADC LSB. ``short_q`` carries 4 fraction bits, and the difference
in its rule is a signed 16-bit value shifted arithmetically, so ``short_q``
stays between 0 and 2047 x 16. Its time constant of 2^k cycles is 4 channel
bits at the default ``dropout_win_shift`` of 1 in both modes. ``amp_avg_q``
and ``short_avg_q`` follow the same rules about the slow centre. Note that
``pick_q`` compares the two filters one cycle before the table reads them.

The slow centre ``centre_avg_q`` is a first-order average of ``centre`` with a
time constant of 2^(8 + m) cycles (128 channel bits). ``centre_diff_q`` is
signed 19-bit and ``centre_avg_q`` signed 18-bit, both with 8 fraction bits,
so centre_avg_q >> 6 is four times the slow centre, in the units of
``bit_q``.

   centre_diff_q' = (centre << 8) - centre_avg_q

   centre_avg_q' = centre << 8 while ``warm_q`` is 0, else centre_avg_q +
   (centre_diff_q >> (8 + m))

LOG converts an 11-bit magnitude v through the table. With o = 3 for v >=
1024, o = 2 for v >= 512, o = 1 for v >= 256 and o = 0 otherwise,

   LOG(v) = DB[v >> o] + 59 x o.

``short_level_q`` is the input-referred level of the short measure. It is
referred to ``gain_ref_q`` (see Input-referred level) in the same way as the
peak-to-peak levels, and the constant 53 places the channel of the model
(PR(3,4,4,3) class, Gaussian PW50 of 2.5 bits, max-entropic runs of 3 to 9
bits, 48 LSB amplitude at gain code 128, seen through the anti-alias low-pass
of the interface specification at code 8) at level 389, close to the level 390
of its peak-to-peak envelope at the default target. The levels in this document
hold for that channel only. With run lengths drawn uniformly from 3 to 9 bits
the same channel reads about 1 dB (10 steps) higher (``make fe-levels
FE_LEVELS_RUNS=uniform``, seeds 1 to 4), enough that a fade to 40 % is not
reliably flagged.

Smoothed level
~~~~~~~~~~~~~~

``track_avg_q`` is a first-order average of ``short_level_q`` with a time
constant of 2^(9 + m) cycles. ``track_diff_q`` is signed 25-bit and
``track_avg_q`` signed 24-bit, both with 12 fraction bits.

   track_diff_q' = (short_level_q << 12) - track_avg_q

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - track_avg_q'
   * - ``warm_q`` = 0
     - short_level_q << 12
   * - dropout_q & mask[0]
     - track_avg_q
   * - ``catch_low_q`` (see Catch-up)
     - catch_target_q << 12
   * - otherwise
     - track_avg_q + (track_diff_q >> (9 + m))

The smoothed level is track_level = track_avg_q >> 12. It starts from the
short level, which has settled by the time ``warm_q`` rises. The average is
frozen while an enabled dropout flag is set, so a dropout does not pull it down
and the dropout test keeps its reference until the signal returns.

Catch-up
~~~~~~~~

A genuine fall of the level by 6 dB comes within a few steps of the dropout
depth, so the data pattern can set the dropout flag for a few bits after the
fall. The smoothed level then lags the new level for several of its time
constants, and without a correction the short level could cross the dropout
depth again a few hundred bits later. After every dropout hold the unit
therefore measures the mean short level over a window of 2^(7 + m) cycles (64
channel bits). If that mean lies more than 20 steps below the smoothed level,
the smoothed level is replaced by the mean plus 12 steps, and another window
follows. The second window is needed because the gain loop restarts from its
restored code at the end of the hold, and while it climbs the reference code
``gain_ref_q`` lags, so the first mean reads high. The margin of 12 steps is
there so that a mean pulled low by the data pattern does not set the off-track
flag of a track 6 dB weaker, whose level lies only about 10 steps above the set
level. A dropout that ends with the signal back at its old level leaves the
mean within a few steps of the frozen level and the smoothed level unchanged.

Let held = dropout_q & mask[0] and W = 2^(7 + m). The following registers
are updated in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - register
     - width
     - next value
   * - ``drop_held_q``
     - 1
     - held
   * - ``catch_check_q``
     - 1
     - warm_q & ~held & catch_q & (catch_count_q = W - 1)
   * - ``catch_low_q``
     - 1
     - warm_q & ~held & catch_check_q & (catch_mean + 20 < track_level),
       compared as signed 13-bit values
   * - ``catch_target_q``
     - signed 12
     - catch_mean + 12

Here catch_mean = catch_sum_q >> (7 + m), taken as a signed 12-bit value. The
window registers are ``catch_q`` (1 bit), ``catch_count_q`` (8 bits) and
``catch_sum_q`` (signed 20-bit). The first row that applies sets their next
values.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - condition
     - catch_q', catch_count_q', catch_sum_q'
   * - ``warm_q`` = 0 or held
     - 0, 0, 0
   * - ``drop_held_q`` or ``catch_low_q``
     - 1, 0, 0
   * - ``catch_q``
     - (catch_count_q != W - 1), catch_count_q + 1, catch_sum_q + short_level_q
   * - otherwise
     - unchanged

A window therefore opens in the cycle after the one in which the enabled
dropout flag falls, and sums the short level of exactly W cycles. The test
follows in the next cycle, and the new smoothed level is seen two cycles after
the window closes. A dropout flag that rises again inside the window or
before the load closes the window and cancels the load. Reset and flush clear
every register of this section.

Input-referred level
~~~~~~~~~~~~~~~~~~~~

The ADC sees a new gain code only after the delay of the analog front end,
and the trackers follow it later still. Levels are therefore referred to the
lowest gain code of the last two loop periods, so that a rising gain code
does not make a good signal look weak. At every ``tick`` ``gain_lag1_q`` takes
``gain_code_o`` and ``gain_lag2_q`` takes gain_lag1_q, and in every cycle

   gain_ref_q' = min(gain_code_o, gain_lag1_q, gain_lag2_q).

Levels are in gain code steps (26/256 dB). Thresholds are set in units of two
steps (about 0.2 dB), so a threshold field ``thr`` compares with 2 x thr and a
hysteresis field ``hyst`` adds or removes 2 x hyst. The clear levels of the
dropout, off-track, centre and drift flags, and the hold limit of the drift
test below, are kept in registers that follow their fields one cycle late. The
no-signal levels are compared with their fields directly.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - register
     - next value
   * - ``drop_clear_q``
     - 2 x max(dropout_thr - dropout_hyst, 0)
   * - ``track_clear_q``
     - 2 x (offtrack_thr + offtrack_hyst)
   * - ``centre_clear_q``
     - max(centre_win - offtrack_hyst, 0)
   * - ``drift_clear_q``
     - max(drift_win - offtrack_hyst, 0)
   * - ``hold_limit_q``
     - max(drift_hold_limit, 1) - 1

Dropout
~~~~~~~

A dropout is a fast fall of the short level below the smoothed level.
``dropout_thr`` is the depth of that fall, not an absolute level, because the
data pattern alone moves the short level by about 5 dB and the noise of a
weak signal lifts it, so no absolute level separates a dropout to 10 % from a
track at 40 % over the specified SNR range.

   drop_rel_q' = short_level_q - track_level (signed 12-bit)

A fall is deep in a cycle in which drop_rel_q < -2 x ``dropout_thr``, and it
must stay deep for two channel bits before it sets the flag. ``drop_run_q`` (3
bits) counts the deep cycles in a row. It adds 1, saturating at 7, in a cycle
that is deep, in which ``warm_q`` is 1 and which is not a restart, and it takes
0 in every other cycle and at flush. The relative test is 1 in a deep cycle in
which drop_run_q >= 2^(2 + m) - 1, and once ``dropout_q`` is set it stays 1
until drop_rel_q >= -drop_clear_q. The flag also covers a beam with no signal.

   dropout_q' = quiet_q' | (relative test)

The wait keeps the flag low through a dip of the data pattern. On a track 6 dB
weaker at 20 dB, whose signal lies only 14 dB above the noise, a stretch of
short runs together with the noise can pull the short level down by the depth
for about one channel bit. A dropout stays down for its whole length, so the
wait adds under two channel bits to its detection.

A slow fade moves the smoothed level with it and does not set the flag. A
fall that spans a few hundred channel bits is judged by both tests, and
either can flag it first.

No signal
~~~~~~~~~

A short level below the set level 2 x ``quiet_set`` counts as no signal.
``quiet_q`` is set when short_level_q < 2 x ``quiet_set`` and cleared when
short_level_q >= 2 x ``quiet_clear``. A ``quiet_clear`` below ``quiet_set`` is
not allowed, because the flag does not settle while the short level lies
between the two levels. Both fields are in ``FE_QUIET``, which
cannot be written while a beam runs.

Silence reads -75 at gain code 128, a dropout to 10 % of the model channel
reads about 130 to 290 over the SNR range, and a good track 389. The default
set level lies between silence and the lowest level of that dropout. Because
the off-track budget counts only holds without an enabled dropout flag, a
silent beam with the dropout source enabled stays in the hold with its codes
unchanged.

``signal_q`` is 0 after reset and flush. It becomes 1 at the end of the first
cycle in which ``warm_q`` is 1, the cycle is not a restart and quiet_q' is 0,
and it then stays 1. A beam that has had a signal keeps its smoothed level
frozen through a loss to silence as through any other dropout.

A beam that has had no signal since reset or flush has a smoothed level taken
from silence, which would flag it off-track long after its signal arrives. Its
detector is therefore warmed up again. A restart cycle is one in which
``warm_q`` is 1, ``signal_q`` is 0, ``quiet_q`` is 1 and short_level_q >= 2 x
``quiet_clear``.
At the edge closing it, cyc_q' = 0, warm_q' = 0 and every flag takes the next
value 0, so the defect ends there. A held beam keeps its codes until the
first tick after ``warm_q`` rises again, and the smoothed level then starts
from the settled short level. With the reset levels, a signal at the level of a
good track of the model channel causes the restart within 32 cycles of its
first pair on ``adc_i``, at 4x and 8x.

Off-track
~~~~~~~~~

``track_q`` is set when track_level < 2 x ``offtrack_thr`` and cleared when
track_level >= ``track_clear_q``. It takes the next value 0 while
``track_mute_q`` is 1 and in a cycle in which ``mute_d`` is 1 (see below).

The smoothed level reads as follows on the model channel with the loops
closed through the front end of the interface specification (four cycles from
a code to the ADC) and the defect holds off (``make fe-levels``). A weaker track
is the model channel with its signal scaled from the first bit and its noise
unchanged. The range covers bits 4,000 to 20,000 of channel seeds 1 to 8 at 4x
and 8x and at 20, 23, 26, 29 and 32 dB, and the mean column gives the range of
the means of single runs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - track
     - smoothed level
     - mean
   * - good
     - 382 to 396
     - 388 to 389
   * - 6 dB weaker
     - 322 to 339
     - 329 to 331
   * - at 40 %
     - 302 to 320
     - 310 to 312

The lowest reading of a track 6 dB weaker lies 2 steps above the default set
level 320, so a genuine 6 dB change of level is followed by the gain loop
without an off-track hold. The steered tests below arm only once the loops have
stayed locked for 3 to 4 level periods, so such a change causes no drift hold
either. A track at 40 % reads 8 to 10 steps below the set level on average and
at most reaches it. It is flagged at its first reading below 320 and stays
flagged, because it never reaches the clear level
328. After a step of the level from 389 to 300 the smoothed level crosses 320
after about 2^(9 + m) x ln(89 / 20) cycles.

Two further off-track tests watch quantities that the loops steer, the centre
level and the drift of the codes away from their slow averages. These steered
tests run only while the drift arming state ``arm_q`` is 1 and the blanking
count ``blank_q`` is 0. Both flags take the next value 0 in any other cycle
and in a cycle in which ``disable_d`` is 1.

After a defect the trackers need a few runs to find the centre again, so the
steered tests are blanked for a while. ``blank_q`` (2 bits) takes 2 when
``defect_q`` is 1 and ``defect_d`` is 0, and otherwise subtracts 1 at every
``snap_tick`` while it is not 0. The blanking lasts from S to 2S cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - flag
     - set when
     - cleared when
   * - ``centre_q``
     - centre_mag_q > ``centre_win``
     - centre_mag_q <= centre_clear_q
   * - ``drift_q``
     - gain_dev_q > ``drift_win`` or offset_dev_q > ``drift_win``
     - both <= drift_clear_q

Defect flag
~~~~~~~~~~~

``defect_mask`` enables the sources. Bit 0 enables the dropout, bit 1 the
off-track level, bit 2 the centre window and bit 3 the code drift. The
decision is formed from the next values of the flags, so a flag and
``defect_o`` rise at the same edge.

   defect_d = (dropout_q' & mask[0]) | (track_q' & mask[1]) | (centre_q' &
   mask[2]) | (drift_q' & mask[3])

   defect_q' = defect_d, start_q' = defect_d & ~defect_q, and ``defect_o`` =
   defect_q

A defect therefore lasts as long as one enabled flag is set. In the first
cycle of ``defect_o`` the codes show the restored snapshot, and they hold it
until ``defect_o`` falls.

Detection delay
~~~~~~~~~~~~~~~

A pair on ``adc_i`` reaches ``short_q`` 5 cycles later and, through the
no-signal test, ``defect_o`` 9 cycles later. A fall of the short filter by the
dropout depth takes a few time constants and then the two channel bits of the
relative test. Let t0 be the first cycle in which ``adc_i`` carries a pair
of a dropout at its full depth. For a dropout to 10 % or less on the model
channel, at 4x and 8x and an SNR of 20 to 32 dB, ``defect_o`` is high from
cycle t0 + 32 at 4x and t0 + 64 at 8x on, which is 16 channel bits in both
modes. Because the filter starts to fall with the signal, a dropout with a
fall of 16 bits is usually flagged before it reaches its full depth.

Hold budgets and disable
------------------------

A change of the gain code that the input level does not explain, or a move of
the offset code, flags a drift, restores an older code and holds the loop that
would correct it. If the restored code lies outside the clear window and the
average is frozen, the hold never ends. The steered tests are therefore armed
only while both loops are locked, and the time spent in the holds they cause
is bounded.

The tests are also armed only some time after the loops lock. After a genuine
step of the input level the gain loop follows within a few updates and locks
again, while the smoothed level takes several of its time constants to follow.
The drift quantity moves by the part of the step that the smoothed level has
not yet followed, and armed at once the drift test would flag it. The count
``settle_q`` (3 bits) counts level periods of 2^(9 + m) cycles, which end in
the cycles in which the low 9 + m bits of ``cyc_q`` are all 1. It is 0 after
reset and flush, takes 0 in every cycle with ``flush_i``, ``disable_d`` or a
lock bit at 0, and otherwise adds 1 at the end of each level period until it
reaches 4. The tests are therefore armed between 3 and 4 level periods after
both loops lock (1,536 to 2,048 cycles at 4x).

``arm_q`` is 0 after reset and flush. The following combinational signals are
defined in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - definition
   * - ``arm_d``
     - arm_q = 0, gain_lock_q = 1, offset_lock_q = 1, settle_q = 4,
       defect_q = 0 and no ``flush_i``
   * - ``steered``
     - (centre_q & mask[2]) \| (drift_q & mask[3])
   * - ``amplitude``
     - (dropout_q & mask[0]) \| (track_q & mask[1])
   * - ``count_d``
     - arm_q & defect_q & steered & ~amplitude & (start_q \| tick)
   * - ``disable_d``
     - (count_d and hold_count_q >= hold_limit_q) or ``mute_d`` (see below)

The next state is set by the first row that applies.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - condition
     - next state
   * - ``flush_i``
     - arm_q' = 0, hold_count_q' = 0
   * - ``disable_d``
     - arm_q' = 0, hold_count_q' = 0, and the disable actions below
   * - ``arm_d``
     - arm_q' = 1, hold_count_q' = 0
   * - arm_q = 1 and a lock bit is 0
     - arm_q' = 0, hold_count_q' = 0
   * - ``count_d``
     - hold_count_q' = hold_count_q + 1
   * - otherwise
     - unchanged

A disable clears both lock bits and counts, so both loops reacquire with their
acquisition shifts from the codes they hold. Both snapshot registers of each
code take the current code, the steered flags are 0 at the same edge, and
``disable_q`` pulses for one cycle. The averages follow the drift quantities
while the tests are disarmed. The tests stay off until both loops have been
locked again for the wait above, and they then start from averages equal to
the values at arming, so a change that has been absorbed does not trigger them
again.

The off-track level test has a budget of its own. It is not steered by the
loops, but a level that sits at the set level would otherwise hold the loops
for as long as it lasts, and the framer would not count the sync misses that
follow. A hold in which the off-track flag is set and an enabled dropout flag
is not is counted in ``track_count_q`` (8 bits). When the count reaches the
limit the same disable actions are taken, and ``track_mute_q`` then keeps the
off-track flag at 0 until the smoothed level is back at or above the clear
level. A genuine off-track is thus flagged and restored once, and then
reported by ``drift_disable`` while the loops follow the weaker signal.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - definition
   * - ``track_count_d``
     - defect_q & track_q & mask[1] & ~(dropout_q & mask[0]) & (start_q \|
       tick)
   * - ``mute_d``
     - track_count_d and track_count_q >= hold_limit_q
   * - ``track_back``
     - track_level >= track_clear_q

The first row that applies sets the next state.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - condition
     - next state
   * - ``flush_i``
     - track_count_q' = 0, track_mute_q' = 0
   * - ``mute_d``
     - track_count_q' = 0, track_mute_q' = 1
   * - ``track_back``
     - track_count_q' = 0, track_mute_q' = 0
   * - ``track_count_d``
     - track_count_q' = track_count_q + 1
   * - otherwise
     - unchanged

Every steered-only hold adds at least 1 to ``hold_count_q`` at its start and 1
at every ``tick`` it spans. Between two arming events the steered tests can
therefore cause at most ``drift_hold_limit`` counted events. The hold time
they cause is at most ``drift_hold_limit`` x P cycles plus 8 cycles for each
hold. A hold whose restored code stays outside the clear window ends after at
most ``drift_hold_limit`` loop periods, and a restored code inside it ends the
hold within 8 cycles, after which the loop either locks the new level or loses
lock within four updates and disarms the tests. In the same way, the
off-track holds between two crossings of the clear level last at most
``drift_hold_limit`` x P cycles plus 8 cycles for each hold.

The two budgets are kept apart. In a hold without an enabled dropout flag,
every update counts towards one of them, the off-track budget while the
off-track level flag is set and the steered budget otherwise. A drift hold
can therefore run into an off-track hold, as it does in a slow fade, and such
a hold lasts at most 2 x ``drift_hold_limit`` x P cycles plus 8 cycles. A
dropout adds its own span to a hold, without a limit.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``status_o`` field
     - value
   * - ``gain_code``, ``offset_code``
     - ``gain_code_o``, ``offset_code_o``
   * - ``gain_lock``, ``offset_lock``
     - gain_lock_q, offset_lock_q
   * - ``dropout``
     - dropout_q, whether enabled or not
   * - ``offtrack``
     - track_q \| centre_q \| drift_q, whether enabled or not
   * - ``defect``
     - defect_q
   * - ``defect_start``
     - start_q, high in the first cycle of each defect
   * - ``drift_disable``
     - disable_q, high for one cycle after each disable

Reset and flush
---------------

A reset sets every register to the value in the reset column, so
``gain_code_o`` is 128 and ``offset_code_o`` is 0 while ``rst_ni`` is low and
until the first ``tick`` after ``warm_q`` rises. ``flush_i``
sets the same registers to the flush column at the edge that closes the cycle
in which it is high, and the registers stay there while it stays high.
Registers not listed, ``cyc_q`` and ``warm_q`` among them, reset and flush to
0.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - register
     - reset
     - flush
   * - ``gain_acc_q``, ``gain_avg_q``
     - 128 << 8
     - gain_init << 8
   * - ``offset_acc_q``, ``offset_avg_q``
     - 0
     - offset_init << 8
   * - gain snapshots
     - 128
     - gain_init
   * - offset snapshots
     - 0
     - offset_init
   * - ``gain_lag1_q``, ``gain_lag2_q``, ``gain_ref_q``
     - 128
     - gain_init
   * - ``target_db_q`` and the clear and limit registers
     - 0
     - not flushed

Register defaults
-----------------

The defaults of the defect detector must work on the model channel at 4x and
8x over an SNR of 20 to 32 dB (``snr_db`` of the channel model). Over that
range a fade to 40 % must be flagged as off-track, a dropout to 10 % must be
flagged within the detection delay above, and a genuine 6 dB step of the level
after lock must not cause repeated holds. Holds that start within 100 bits of
the end of the hold before them count as one. The dropout campaign runs at the
nominal SNR of 26 dB.

The thresholds are input-referred, so their defaults assume a signal that
locks at gain code 128 with the default envelope target of 96, which is the
level 390.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - field
     - default
     - note
   * - ``gain_en``, ``offset_en``
     - 1, 1
     - loops run from reset
   * - ``loop_decim``
     - 2
     - P = 16 cycles at 4x
   * - ``attack_shift``, ``decay_shift``
     - 2, 8
     -
   * - ``agc_target``
     - 96
     - peak-to-peak ADC LSB
   * - ``lock_window``
     - 24
     - the centre of a settled loop reads up to about 32 half-LSB at ticks
   * - ``gain_acq_shift``, ``gain_trk_shift``
     - 2, 6
     - the tracking shifts keep the code noise of a settled loop within 3
       codes of its median at SNR 26 dB, so the codes after a defect can be
       checked to 4 codes
   * - ``offset_acq_shift``, ``offset_trk_shift``
     - 2, 7
     -
   * - ``dropout_thr``, ``dropout_hyst``, ``dropout_win_shift``
     - 43, 12, 1
     - a fall of 86 steps (8.7 dB) below the smoothed level, cleared above
       -62 steps, and a short filter of 4 bits. The wide hysteresis keeps the
       flag from chattering while the level passes through the band at the
       start and end of a dropout.
   * - ``offtrack_thr``, ``offtrack_hyst``
     - 160, 4
     - level 320, about 7 dB below a good track of the model channel
   * - ``centre_win``, ``drift_win``
     - 48, 32
     - the centre of a clean channel wanders by up to about 33 half-LSB with
       long runs and noise peaks
   * - ``defect_mask``
     - 0xF
     - every source enabled
   * - ``snap_shift``, ``slow_avg_shift``
     - 2, 8
     - S = 64 cycles at 4x
   * - ``drift_hold_limit``
     - 32
     -
   * - ``quiet_set``, ``quiet_clear``
     - 64, 80
     - levels 128 and 160 (see No signal)
   * - ``gain_init``, ``offset_init``
     - 128, 0
     -
