Quality monitor (nrc_qmon)
==========================

The quality monitor measures one beam at a time. It takes the phase detector
error, the detector input samples, the framer beats and the defect flag of
every beam, and a selector picks the beam whose taps are registered into the
monitor. Within one measurement window it forms the zero-crossing jitter as a
percentage of the bit period, a 64-bin histogram of the detector input, and
counts of bit errors and error events against the format's test pattern. The
jitter is the root mean square of the phase error over 2^n crossings. It needs
no divider because the mean is a shift, the root is found bit by bit and the
scaling to percent is a constant multiply.

One instance serves the whole build. Firmware starts a measurement through
``QM_CTRL``, and the calibration sequencer starts its own while it owns the
selector.

Ports
-----

All ports are in the core clock domain. The monitor has no ``flush_i``,
because a start clears every datapath state it has.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - core clock, asynchronous reset, active low
   * - ``start_i``
     - in
     - logic
     - clear and start, one-cycle pulse
   * - ``select_i``
     - in
     - logic [2:0]
     - selected beam
   * - ``window_shift_i``
     - in
     - logic [3:0]
     - *n*, the window is 2^n crossings
   * - ``pattern_en_i``
     - in
     - logic
     - pattern check enable
   * - ``sync_len_i``
     - in
     - logic [5:0]
     - ``FRAME_CTRL.sync_len``
   * - ``min_run3_i``
     - in
     - logic
     - ``TARGET.min_run3``
   * - ``phase_error_i``
     - in
     - ``phase_error_t [NUM_BEAMS]``
     - phase detector error of each beam
   * - ``eq_sample_i``
     - in
     - ``eq_sample_t [NUM_BEAMS]``
     - detector input of each beam, the post-equalizer output in ``nrc_rdc1``
       and the canceller output in ``nrc_rdc4``
   * - ``beat_i``
     - in
     - ``beat_t [NUM_BEAMS]``
     - framer beat of each beam (``nrc_framer.beat_o``)
   * - ``defect_i``
     - in
     - logic [NUM_BEAMS]
     - front-end defect flag of each beam (``defect_o`` of the beam)
   * - ``hist_bin_i``
     - in
     - logic [5:0]
     - histogram bin to read
   * - ``status_o``
     - out
     - ``qm_status_t``
     - busy, done, invalid
   * - ``jitter_o``
     - out
     - logic [15:0]
     - jitter in percent of the bit period, 8 fractional bits
   * - ``hist_count_o``
     - out
     - logic [23:0]
     - count of bin ``hist_bin_i``
   * - ``bits_o``, ``bit_errors_o``, ``error_events_o``
     - out
     - logic [31:0]
     - pattern check counts

The framer beat is needed because it is the first place where the frame start
is known on the same bit as the bit itself. The beam offers it as its
``beat_o`` tap, the framer output ahead of the output buffer, so the check is
free of stream backpressure. ``soft_bit_o`` of the beam is not used.

Taps and window
---------------

In every cycle the taps of beam ``select_i`` (all zero for a beam that is not
built) are registered as one set, ``defect_i`` included. The set registered
from cycle *t* is processed in cycle *t* + 1.

A start happens in a cycle in which ``start_i`` is high or ``select_i``
differs from its value in the previous cycle (reset value 0). At the end of
that cycle every count, the histogram, the accumulator and the jitter are
cleared, ``invalid`` is cleared, *n* is taken from ``window_shift_i``, partial
results in the pipeline are discarded, and the monitor enters the measuring
state. A start in any state, including a measurement in progress, restarts the
monitor, so there is only ever one measurement. The window therefore contains
the taps of the start cycle and of every following cycle up to the end cycle.

A crossing is a tap with ``phase_error.valid`` set. The end cycle is the cycle
that processes the 2^n-th crossing of the window. Taps processed after it are
ignored. The histogram and the defect check take the taps of the end cycle,
and a beat processed in the end cycle is checked in full.

The window is invalid when a set processed in any cycle from the first cycle
of the window to the end cycle has ``defect_i`` high, or ``eq_sample`` with
both ``valid`` and ``defect`` set. ``invalid`` is a register and shows such a
set from the cycle after the one that processed it.

``done`` is set 26 cycles after the end cycle and stays set until the next
start. ``busy`` is high from the cycle after a start until ``done`` is set.
After reset the monitor is idle with ``busy``, ``done`` and ``invalid`` low,
every count, every histogram bin and the jitter at 0, and it processes no tap
until the first start. A window that never reaches 2^n crossings (for example
on a beam that is not built or not locked) stays busy until the next start.

Jitter
------

Let ``e`` be ``phase_error.error``, a 12-bit two's complement value in 2^-9
pre-equalized samples. The nominal bit period is 4 samples, which is 2,048
LSBs in both modes. The jitter is taken against this nominal period and not
against the loop's frequency.

Every crossing adds ``e*e`` to an unsigned 38-bit accumulator ``S``. The
square is formed from two 6-bit halves, ``e = 64*h + l`` with ``h = e[11:6]``
signed and ``l = e[5:0]`` unsigned, as ``4096*h*h + 128*h*l + l*l``, which is
exact. After the window

.. code-block:: text

   Q = S * 2^(16 - n)                        40 bits
   R = floor(sqrt(Q))                        20 bits, restoring method
   J = floor((25*R + 256) / 2^9)             16 bits

``R`` is the root mean square error in 2^-8 LSB, and ``J`` is the jitter in
percent with 8 fractional bits, because one percent of the bit period is
20.48 LSBs and 256/(256 x 20.48) = 25/512. ``J`` is 25,600 for an error of a
full bit, so it never saturates.

The root takes one result bit per cycle over 20 cycles, from the top pair of
bits of ``Q`` down::

   rem = 0, root = 0
   for i = 19 down to 0:
       rem   = 4*rem + Q[2i+1:2i]
       trial = 4*root + 1
       if rem >= trial: rem = rem - trial, root = 2*root + 1
       else:            root = 2*root

The jitter reads 0 from a start until ``done``.

Histogram
---------

Every processed ``eq_sample`` with ``valid`` set adds one to bin
``(sample + 128) >> 2``, that is ``{~sample[7], sample[6:2]}``, where the
sample is 8-bit two's complement. Bin 0 holds -128 to -125 and bin 63 holds
124 to 127. Each bin is a 24-bit counter that saturates at 2^24 - 1.
Samples with ``defect`` set are counted too. ``hist_count_o`` shows bin
``hist_bin_i`` of the current cycle. A sample processed in cycle *p* is
counted on ``hist_count_o`` from cycle *p* + 2, and a start in cycle *t* drops
the samples processed in *t* - 1 and *t*.

Pattern check
-------------

The test pattern fills every frame after the sync mark. Bit *j* of the
pattern (*j* = 0 for the first bit after the mark) is ``p[floor(j/r)]``,
where the run ``r`` is 3 when ``min_run3_i`` is set and 2 otherwise, so each
generator bit is repeated to the minimum run. The generator is the PRBS7
sequence of x^7 + x^6 + 1 from the seed 0x7E::

   s = 0x7E
   p[m] = s[0]
   s    = {s[5:0], s[6] ^ s[5]}       after each generator bit

The sequence starts 0000001000001100001010001111... and has period 127. It
starts with a 0 because the default sync mark ends with two zeros, so the run
that crosses the junction is not shorter than the minimum run. The frame
length minus the mark is not always a multiple of ``r``, in which case the
last generator bit of a frame is cut short.

A processed beat with ``valid`` set is taken into a shift register and its 16
positions are checked in time order, two per cycle, in the 8 cycles after it
is processed. Positions 2\ *k* and 2\ *k* + 1 of a beat processed in cycle
*p* are checked in cycle *p* + 1 + *k* and are counted on the outputs from
cycle *p* + 3 + *k*. Beats are at least 8 cycles apart, so they never
overlap. For
each position with bit ``d = data[i]`` and erasure ``x = data[112 + i]``, in
order:

1. When ``i`` is 0 and ``user[0]`` (frame start) is set, the frame position
   ``q`` becomes 0, the generator is loaded with the seed, the repeat count
   becomes 0, the event gap ``g`` becomes 8 and the check becomes aligned.
2. Until the first frame start of the window the check is not aligned and the
   position is ignored.
3. When ``q >= L``, with ``L = min(sync_len, 32)``, the position carries the
   expected bit ``s[0]``. If ``pattern_en_i`` is set and ``x`` is 0 the bit is
   compared: ``bits`` adds 1, and a mismatch adds 1 to ``bit_errors``. A
   mismatch with ``g`` equal to 8 also adds 1 to ``error_events``. A mismatch
   sets ``g`` to 0, and a match raises ``g`` by 1 up to 8. The repeat count
   then advances, and when it reaches ``r`` it returns to 0 and the generator
   steps.
4. ``q`` adds 1, saturating at 32. Only whether ``q`` has reached ``L`` matters,
   and ``L`` is at most 32.

Erased positions (defect spans, slip fill, truncated beats) are not compared
and leave ``g`` unchanged, but they advance the pattern. An error event is
therefore a group of bit errors in which no two consecutive errors are
separated by 8 or more compared correct bits, and the first error of every
frame starts a new event. Counts are 32 bits wide and saturate at
2^32 - 1. ``pattern_en_i``, ``sync_len_i`` and ``min_run3_i`` are read at
every position in its checking cycle and should be kept constant during a
window.

The pattern check does not limit the window. Beats that arrive after the end
cycle are not checked.

Registers
---------

The register bank maps the monitor as follows.

.. list-table::
   :header-rows: 1

   * - register
     - field
     - connection
   * - ``QM_CTRL``
     - [0] clear and start
     - ``start_i`` in the cycle after the write
   * -
     - [6:4] select, [11:8] window shift, [16] pattern check enable
     - ``select_i``, ``window_shift_i``, ``pattern_en_i``
   * - ``QM_STATUS``
     - [0] done, [1] invalid, [2] busy
     - ``status_o``
   * - ``QM_JITTER``
     - [15:0]
     - ``jitter_o``
   * - ``QM_HIST_SEL``, ``QM_HIST_DATA``
     - [5:0], [23:0]
     - ``hist_bin_i``, ``hist_count_o``
   * - ``QM_BIT_ERRORS``, ``QM_ERROR_EVENTS``, ``QM_BITS``
     - [31:0]
     - ``bit_errors_o``, ``error_events_o``, ``bits_o``

The reset value of ``QM_CTRL`` is 0x0000_0A00 (beam 0, 1,024 crossings, check
off), and every other register of the monitor resets to 0. While the
calibration sequencer runs, it drives ``start_i`` and ``select_i`` itself.

Assertions
----------

The RTL checks that ``busy`` and ``done`` are never set together, that the
crossing count never passes 2^n, that the root runs exactly 20 iterations, that
no beat arrives while the shift register still holds positions, that the frame
position stays at or below 32, and that the inputs are known.

Test plan
---------

The unit testbench (``dv/unit/qmon``) takes its expected values from a
reference in the testbench written from this page.

.. list-table::
   :header-rows: 1

   * - test
     - check
   * - ``jitter``, ``jitter_extreme``
     - jitter of Gaussian and constant errors for *n* from 0 to 15, including
       -2,048 over 2^15 crossings, and ``done`` 26 cycles after the end cycle
   * - ``defect``
     - ``invalid`` after a defect inside the window
   * - ``histogram``
     - all 64 bins after 3,000 samples with gaps and repeated bins
   * - ``pattern``
     - bits, bit errors and error events with planted errors, bursts and
       erasures at minimum run 2 and 3 and mark lengths 0, 20 and 32
   * - ``restart``, ``reset_traffic``
     - a selector change and a reset in the middle of a window
   * - ``saturate``
     - two histogram bins and the three pattern counts preloaded close to their limits
       (the counts after the clear of a start), then counted past them. Every bin and
       count must stop at its largest value

