Inter-track crosstalk canceller (nrc_xtc)
=========================================

Each beam of ``nrc_rdc4`` reads its own track and, at a lower level, the two
adjacent tracks. The adjacent beams read those tracks directly, so their
signals serve as references for cancelling them. The canceller sits in every
beam of ``nrc_rdc4`` between ``nrc_posteq`` and ``nrc_viterbi``. It subtracts
an adaptive estimate of the crosstalk of each neighbour that the build has,
and the detector works on its output. Beams 0 and 3 have one neighbour each,
and the track outside the band is read by no beam and stays uncancelled.
``nrc_rdc1`` has no canceller, and nothing in it changes.

For each neighbour the canceller keeps a reference interpolator, a second
``nrc_interp`` that reads the neighbour's pre-equalized lanes and is driven by
the beam's own NCO strobes. It gives the neighbour's signal at the beam's own
strobe instants. A finite impulse response filter of ``XTC_TAPS`` bit-spaced
taps per neighbour forms the estimate from these reference samples. The taps
adapt by least mean squares from the same error that drives the
post-equalizer, formed once from the canceller output.

The spots of the head are not exactly in line across the tracks, so the
crosstalk of a neighbour reaches the beam some bits before or after the
neighbour reads the same place. Both streams are indexed by the beam's strobe
count. The post-equalized stream is delayed by a fixed number of strobes S,
and each neighbour's reference is read from a delay line at a programmable
offset. The detection latency therefore does not depend on the skew settings.

In this document beam *k* is the beam that holds the canceller. Its neighbour
*j* = 0 is beam *k* - 1 and its neighbour *j* = 1 is beam *k* + 1. Everything
is defined cycle by cycle on the rising edges of ``clk_i``, with the
conventions of the document *Adaptive post-equalizer*: a name with the suffix
``_q`` is a register, and a primed name (``x'``) is the value it takes at the
edge that closes the cycle.

Parameters
----------

The values are localparams of ``nrc_pkg``. ``XTC_TAPS`` is the only free one.
It is odd, from 3 to 7, and the rest follow from it.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - name
     - value
     - meaning
   * - ``XTC_TAPS`` (T)
     - 5
     - taps per neighbour
   * - ``XTC_CENTRE``
     - 2
     - (T - 1) / 2, the tap aligned with the skew
   * - ``XTC_NEIGHBOURS``
     - 2
     - neighbours per beam
   * - ``XTC_SKEW_MAX``
     - 8
     - largest skew magnitude in bits
   * - ``XTC_MAIN_DELAY`` (S)
     - 10
     - 8 + ``XTC_CENTRE``, main delay in strobes
   * - ``XTC_EQ_DELAY``
     - 5
     - (``POSTEQ_TAPS`` - 1) / 2, the delay of the post-equalizer's centre tap in
       strobes
   * - ``XTC_REF_DEPTH``
     - 21
     - 2 x ``XTC_SKEW_MAX`` + ``XTC_EQ_DELAY``, reference delay line entries
   * - ``XTC_CROSS_CYCLES``
     - 2
     - registers on the lanes and strobes of the reference path
   * - ``XTC_ALIGN_CYCLES``
     - 6
     - alignment of the reference samples to the post-equalized samples
   * - ``XTC_PIPE_DEPTH`` (P)
     - 8
     - filter pipeline in cycles
   * - ``XTC_LATENCY``
     - 18
     - S + P, added to the detection latency
   * - ``XTC_STORE_DEPTH``
     - 32
     - entries of the canceller's pairing store
   * - ``POSTEQ_STORE_DEPTH_XTC``
     - 64
     - entries of the post-equalizer's pairing store in ``nrc_rdc4``

With T = 3 the main delay is 9 and with T = 7 it is 11. A tap count other
than 5 is set only if the floating-point model shows that another count is
needed at the specified crosstalk, or when the unit is laid out on its own at a
reduced size.

Ports
-----

All ports are in the core clock domain. Types are from ``nrc_pkg``, except
``nco_strobe_t``, which is from ``nrc_timing_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 20 8 30 42

   * - port
     - dir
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
     - the beam's datapath flush
   * - ``cfg_i``
     - in
     - ``xtc_cfg_t``
     - subtract and adapt enables, step and leakage shifts, skews
   * - ``tap_write_i``
     - in
     - ``xtc_tap_write_t``
     - tap write from the register bank
   * - ``target_i``
     - in
     - ``target_cfg_t``
     - target taps
   * - ``hold_i``
     - in
     - ``hold_t``
     - defect and settling holds of beam *k*
   * - ``adapt_i``
     - in
     - logic
     - adaptation qualified by beam *k*'s lock state, the level that drives
       the post-equalizer's ``adapt_i``
   * - ``mode_i``
     - in
     - ``osr_mode_e``
     - mode of beam *k*'s pre-equalized lanes, in the cycle of ``nco_strobe_i``
   * - ``nco_strobe_i``
     - in
     - ``nco_strobe_t``
     - beam *k*'s NCO strobes, the same that drive its own interpolator
   * - ``neighbour_i``
     - in
     - ``xtc_neighbour_t [2]``
     - lanes and state of beams *k* - 1 and *k* + 1, from their registers
   * - ``eq_i``
     - in
     - ``eq_sample_t``
     - post-equalized sample y, ``eq_o`` of ``nrc_posteq``
   * - ``tentative_i``
     - in
     - ``tentative_t``
     - one tentative decision per output sample, in order
   * - ``eq_o``
     - out
     - ``eq_sample_t``
     - canceller output z, to the detector
   * - ``tick_o``
     - out
     - logic
     - one pulse per strobe on ``eq_i``, for the detector's strobe count
   * - ``error_o``
     - out
     - ``lms_error_t``
     - the shared error, to the post-equalizer and the fade flag
   * - ``coef_o``
     - out
     - ``xtc_coef_t [2][T]``
     - current taps
   * - ``status_o``
     - out
     - ``xtc_status_t``
     - per neighbour, whether the reference of the last input strobe was
       present and whether ``neighbour_q[j].settle`` is clearing the taps

``nrc_beam`` drives ``neighbour_o`` (``xtc_neighbour_t``) from registers that
load in every cycle: its pre-equalized lanes, ``run`` (the inverse of its
datapath flush), ``phase_lock`` (``timing_status_o.phase_lock``) and
``settle`` (the pre-equalizer's ``settle_o``). ``nrc_rdc_core`` connects
``neighbour_o`` of beam *k* - 1 to ``neighbour_i[0]`` of beam *k* and that of
beam *k* + 1 to ``neighbour_i[1]``. A neighbour that the build does not have is
tied to zero, so its ``run`` is 0.

Notation and formats
--------------------

All values are integers. ``x >> s`` is an arithmetic shift to the right, which
rounds towards minus infinity, and ``clamp(x, lo, hi)`` limits ``x`` to the
closed range.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - format
   * - post-equalized sample y, output z
     - 8-bit two's complement, in level units
   * - reference sample r
     - 10-bit two's complement (``strobe_t``), in the units of the
       interpolator output. rh = r >> 5 is its signed upper part (-16 to 15)
       and rl = r - 32 rh its unsigned lower part (0 to 31).
   * - tap c_j[m]
     - acc_j[m] >> 16, 16-bit two's complement with 14 fraction bits (0x4000
       is 1.0)
   * - accumulator acc_j[m]
     - 32-bit two's complement
   * - error e
     - 10-bit two's complement, e = z - level
   * - product, sum
     - exact, the sum fits 29 bits at T = 7

Reference path
--------------

All beams are sampled by the same ADC word clock, and their pre-equalizers
have equal latency in a given mode, so the lanes of a neighbour in a cycle
were taken at the same instant as those of beam *k*. The lanes cross between
beams through two registers, ``neighbour_o`` in the neighbour and
``neighbour_q[j]`` in the canceller. ``nco_strobe_i`` and ``mode_i`` pass
through two registers (``strobe_delay_q``) in the canceller. Reference
interpolator *j* reads ``neighbour_q[j].lanes`` with the delayed strobes. It
therefore gives r_j[n], the neighbour's signal at beam *k*'s strobe instant *n*,
exactly two cycles after beam *k*'s own interpolator gives the strobe *n* to
the post-equalizer. The reference path is outside the timing loop, whose
latency stays 11 cycles.

Neighbour *j* is active in a cycle when ``neighbour_q[j].run`` is 1 and
``neighbour_q[j].lanes.mode`` equals the delayed ``mode_i``. The flush of
reference interpolator *j* is ``flush_i`` or the neighbour not being active, so
it is cleared while the neighbour is disabled, flushed or in the other mode.
``flush_i`` also clears ``strobe_delay_q``.

A sample of the reference interpolator is good when its ``valid`` is 1, its
``defect`` is 0 and ``neighbour_q[j].phase_lock`` is 1 in the cycle it leaves
the interpolator. Sample and good flag then pass a valid-qualified shift of
``XTC_ALIGN_CYCLES`` stages. A reference sample of strobe *n* is therefore on
``ref_j`` in the same cycle as y[n] is on ``eq_i``. When ``ref_j.valid`` is 0
in a cycle with ``eq_i.valid``, the reference of that strobe is absent. It is
absent for a missing neighbour, for an inactive one, and for the strobes that
an inactive neighbour's interpolator dropped. A sample that the interpolator
gives in the first cycle of its flush comes from its output register and is
still present.

Strobe delays and skew
----------------------

An input strobe is a cycle with ``eq_i.valid`` = 1 and ``flush_i`` = 0.
Input strobe *n* carries y[n] and, for each neighbour, r_j[n] or an absent
reference. Every delay line below shifts on input strobes only, so the
alignment does not depend on how the strobes are spaced in time.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - register
     - content after the edge of input strobe *n*
   * - ``main_q[0..S-1]``
     - main_q[i] = (y, defect, valid) of strobe n - i
   * - ``ref_line_q[j][0..20]``
     - ref_line_q[j][i] = (r_j, good) of strobe n - i
   * - ``ref_window_q[j][0..T-1]``
     - ref_window_q[j][m] = (u_j, good) of strobe n - m

The skew of neighbour *j* is δ_j = clamp(``cfg_i.skew[j]``, -8, 8), taken in
the cycle of the input strobe. The post-equalized sample y[t] carries the bit
of strobe t - 5 through the centre tap of the post-equalizer. A skew of 0
lines the neighbour up with that bit, and a positive skew means that the
neighbour reads a place on its track δ bits after beam *k* picks up its
crosstalk. The selected reference of input strobe *n* is u_j[n] = r_j[n - o_j]
with o_j = 13 - δ_j (5 to 21), read from ``ref_line_q[j][o_j - 1]`` before the
shift. u_j[n] enters ``ref_window_q[j][0]``.

When the reference of neighbour *j* is absent at input strobe *n*, every entry
of ``ref_line_q[j]`` and ``ref_window_q[j]`` is loaded with sample 0 and good
0 instead of shifting. The contribution of that neighbour is then zero from
strobe *n* on, until good samples have filled the window again.

Input strobe *n* produces the output of strobe t = n - S when
``main_q[S-1].valid`` is 1 before the shift. The first S input strobes after a
flush or reset produce no output, and every later one produces exactly one.
The window of that output holds u_j[n - m] = r_j[t - 5 + XTC_CENTRE - m + δ_j]
for tap *m*, so the centre tap meets r_j[t - 5 + δ_j]. The newest reference
the window can need (δ = 8, m = 0) is r_j[t + S - 5], and the oldest (δ = -8,
m = T - 1) is r_j[t + S - 21 - (T - 1)]. A skew of -8 to +8 bits therefore
reaches every tap at either end. The 5 strobes of the post-equalizer are taken
up by the reference line, so S and the detection latency do not depend on
them.

Filter
------

For an output strobe t,

   z[t] = clamp(floor((2^14 y[t] - sum over j, m of c_j[m] u_j[t + S - m]) / 2^14 + 1/2), -128, 127)

where the sum is left out when ``subtract`` is 0 in the cycle of the input
strobe. With ``subtract`` = 0, or with all taps zero, z equals y. The pipeline has one
valid bit per stage and loads its data registers as the post-equalizer does.
The input strobe is in cycle *a*.

.. list-table::
   :header-rows: 1
   :widths: 10 32 58

   * - stage
     - register
     - value loaded
   * - X1
     - ``main_sample_q``, ``main_defect_q``, ``subtract_q``
     - y and defect of ``main_q[S-1]``, ``cfg_i.subtract``, together with the
       shifts above (in cycle *a*). X1 is valid only when the input strobe
       produces an output.
   * - X2
     - ``partial_high_q[j][m]``, ``partial_low_q[j][m]``
     - c_j[m] x uh and c_j[m] x ul of ``ref_window_q[j][m]``, with c_j[m] of
       cycle *a* + 1
   * - X3
     - ``product_q[j][m]``, ``main_term_q``
     - -((partial_high_q << 5) + partial_low_q) when ``subtract_q`` is 1, else
       0, and ``main_sample_q`` << 14
   * - X4 to X7
     - adder tree
     - four levels over the 2T + 1 terms, missing terms taken as zero
   * - X8
     - ``eq_o``
     - sample = clamp((sum + 8192) >> 14, -128, 127), the defect flag of
       ``main_q[S-1]``, valid 1

``eq_o.valid`` is high in cycle *a* + 8 for an input strobe in cycle *a* that
produces an output. ``eq_o.sample`` and ``eq_o.defect`` keep their values in
cycles without a valid output. The tree keeps four levels for every T, so P is
8 cycles for every tap count.

``tick_o`` is 1 in cycle *a* + 1 for every input strobe in cycle *a*,
including the first S.

Error
-----

The error is formed once, in the canceller, and both adaptive units use it.
At the edge at which ``eq_o`` is loaded with a valid sample, the entry
(z_t, defect d_t, and u_j and good of ``ref_window_q[j][0]`` as loaded at X1
of the same strobe) is written into a store of ``XTC_STORE_DEPTH`` entries. In
a cycle with ``tentative_i.valid`` = 1 the oldest entry is read and removed.
The store, its contract with the detector, the level rebuilt from the
tentative decisions and ``bits_q`` follow the document *Adaptive
post-equalizer*, section Pairing FIFO and section Error, with z in place of
the post-equalizer output. A read shifts u_j and its good flag into
``decision_window_q[j]`` (element 0 the newest, T entries).

.. list-table::
   :header-rows: 1
   :widths: 10 32 58

   * - stage
     - register
     - value loaded
   * - E1
     - ``paired_sample_q``, ``paired_level_q``, ``error_defect_q[1]``
     - z_t, its level and d_t (in cycle *d*, the cycle of the read), with the
       shifts of ``bits_q`` and the decision windows
   * - E2
     - ``error_q``, ``error_window_q[j][m]``, ``window_good_q[2][j]``,
       ``error_defect_q[2]``
     - paired_level_q - paired_sample_q, the decision windows, and the AND of
       the T good flags of each
   * - E3
     - ``error_partial_high_q[j][m]``, ``error_partial_low_q[j][m]``
     - e x uh and e x ul of error_window_q[j][m], with e = -error_q
   * - E4
     - ``update_term_q[j][m]``
     - (((error_partial_high_q << 5) + error_partial_low_q) << 14) >> ``mu_shift``
   * - E5
     - ``acc_q[j][m]``
     - the update below, in cycle *d* + 4

``error_o.value`` is ``error_q`` and ``error_o.valid`` is the valid bit of
E2, in cycle *d* + 2. ``error_q`` holds level - z, the sign that the
post-equalizer's update and the beam's fade flag use, and e = z - level is its
negation. Both stay within -428 to 427, so the negation is exact. The
product and the shift of E4 are formed without overflow.

Tap update
----------

The error rises with a post-equalizer tap and falls with a canceller tap, so
the two updates have opposite signs and both descend the same mean square
error:

   w -= 2^-(mu_shift + 16) e x (post-equalizer, ``LMS``)

   c += 2^-(mu_shift + 16) e u (canceller, ``XTC_CTRL``)

each with its own leakage 2^-leak_shift of the tap. A leak register
``leak_q[j][m]`` takes acc_q[j][m] >> ``leak_shift`` in every cycle, or 0 when
``leak_shift`` is 0.

``freeze`` is ~``adapt`` | ~``subtract`` | ~adapt_i | hold_i.defect |
hold_i.settle | ``error_defect_q[4]``, and ``freeze[j]`` is ``freeze`` |
~``window_good_q[4][j]``, all of the cycle of E4. The taps of a neighbour
therefore adapt only while subtraction is enabled and beam *k* qualifies its
own adaptation as the post-equalizer's does, and they are frozen while
any sample of the update window is absent, carries the neighbour's defect
flag or was taken while the neighbour was not phase-locked. The previous
defect hold is kept in ``hold_q``. The first row that applies sets
``acc_q[j][m]'``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - acc_q[j][m]'
   * - ``neighbour_q[j].settle`` = 1 (neighbour swap)
     - 0
   * - ``tap_write_i.write`` for neighbour *j*, tap *m*
     - tap_write_i.value << 16
   * - ``flush_i``
     - acc_q[j][m]
   * - hold_i.defect = 1 and hold_q = 0 (restore)
     - snap_old_q[j][m] << 16
   * - E4 valid and ``freeze[j]`` = 0
     - clamp(acc_q + update_term_q - leak_q, -2^31, 2^31 - 1)
   * - otherwise
     - acc_q[j][m]

``coef_o[j][m]`` is acc_q[j][m] >> 16 in every cycle.

Post-equalizer in nrc_rdc4
--------------------------

In ``nrc_rdc4`` the post-equalizer is built with ``EXTERNAL_ERROR`` = 1. It no
longer forms an error of its own and ignores ``tentative_i``. Its input
``error_i`` is the canceller's ``error_o``. Its pairing store has
``POSTEQ_STORE_DEPTH_XTC`` entries, because the error now arrives up to S + P
+ 34 strobes after the output that it pairs with. The store keeps one entry per
strobe and the window is read as consecutive entries, so no array exceeds
4,096 bits (64 entries of 19 bits).

A cycle with ``error_i.valid`` = 1 reads the oldest entry (x_k, y_k, d_k) and
starts the error pipeline in place of the tentative decision. E1 shifts x_k
into ``decision_window_q`` and loads ``error_i.value`` and d_k. E2 loads
``error_q`` with that value, and E3 to E5 are unchanged, so the update is the
existing w += 2^-(mu_shift + 16) (level - z) x, which is w -= 2^-(mu_shift +
16) e x. For a read in cycle *d* of the
canceller's store, the canceller's taps change at the edge that closes cycle
*d* + 4 and the post-equalizer's at the edge that closes cycle *d* + 6. The
fade flag of ``nrc_beam`` takes the canceller's ``error_o``, and the histogram
of the quality monitor takes ``eq_o``, the detector input. In ``nrc_rdc1``
the post-equalizer is built with ``EXTERNAL_ERROR`` = 0 and is unchanged.

Snapshots
---------

The taps are kept in snapshots ``snap_new_q[j][m]`` and ``snap_old_q[j][m]``
under the rule of the post-equalizer, with its own 7-bit counter, so that a
rising defect hold restores the taps from at least 128 cycles before it. No
snapshot is taken in a cycle with ``flush_i``. A tap write loads both
snapshots of that tap with the written value. A neighbour swap clears both
snapshots of that neighbour's taps in every cycle in which it clears the taps.

Neighbour state
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - state of neighbour *j*
     - canceller
   * - active, phase-locked, no defect
     - subtracts, and adapts when ``subtract`` and ``adapt`` are set and beam
       *k* is not held
   * - not phase-locked, or its samples carry its defect flag
     - subtracts with frozen taps
   * - disabled, flushed or in the other mode
     - reference absent, contribution zero, taps frozen, reference
       interpolator and delay lines cleared. It rejoins when it runs again in
       the same mode.
   * - swap (coefficients, cutoff code or mode)
     - taps and their snapshots held at zero for every cycle of the
       neighbour's settling hold (the document *Pre-equalizer*, section Swap
       timing), then adapting from zero

Clearing the taps keeps the residual after a neighbour's swap no worse than
with no cancellation. ``PEQ_CFG.settle_span`` of 0 gives no settling hold and
so no clear, and it must not be used while cancellers adapt.

Flush and reset
---------------

A reset clears every register to 0, so the taps and snapshots start at zero.
``flush_i`` clears ``main_q``, the reference delay lines and windows,
``strobe_delay_q``, the reference interpolators and alignment shifts, the
store, ``bits_q``, the decision windows, every valid bit, ``hold_q``, the
snapshot counter and ``eq_o``. It keeps the taps and snapshots, as a flush of
the beam keeps what the canceller has learned. A disabled beam is held in
flush. Settings are not affected by a flush.

Detection latency
-----------------

The detection latency of both builds is counted in post-equalized samples,
from the sample of a bit on ``nrc_posteq.eq_o`` to the bit leaving
``nrc_sova``. In ``nrc_rdc4`` the detector counts its strobes on ``tick_o``
instead of ``eq_i.valid``. Bit *k* leaves ``nrc_sova`` exactly 2 cycles after
tick *k* + L arrives, and ticks 0 to L - 1 after a flush give no output.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - part
     - strobes
   * - main delay S
     - 10
   * - canceller pipeline P, counted at one strobe per cycle
     - 8
   * - detector, D + F + 1 (48 + 15 + 1)
     - 64
   * - L in ``nrc_rdc4``, constant, limit 96
     - 82

The latency is 81 with T = 3 and 83 with T = 7. ``BUILD.detect_latency``
reports 64 in ``nrc_rdc1`` and 64 + ``XTC_LATENCY`` in ``nrc_rdc4``.

Only the release of the bits follows the ticks. The detector, the
unreliable-strobe and defect flags of ``nrc_sova`` and its erasure guards work
on the canceller output, so a strobe is unreliable when ``eq_o.defect`` of the
canceller or ``reacquire_i`` is 1 in the cycle in which its output z arrives.
Strobe k + 63 of the canceller output always arrives before tick k + L, so
every guard is complete when bit k leaves.

Registers
---------

The canceller registers sit in each beam window of ``nrc_rdc4`` and are given
in the interface specification, section Beam window. They reach the unit as
``xtc_cfg_t`` from cycle *t* + 1 for a write executed in cycle *t*. A tap
write gives ``xtc_tap_write_t`` with ``write`` high in cycle *t* + 1 only, so
the tap takes the value at the edge that closes cycle *t* + 1. A read returns
c_j[m] of cycle *t*. A skew change takes effect at the next input strobe
without clearing the windows or taps, so its first T - 1 outputs mix both
alignments. Firmware should clear ``subtract`` before it changes a skew.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - field
     - default
     - note
   * - ``subtract``
     - 0
     - set by the calibration sequencer at the end of a run
   * - ``adapt``
     - 0
     - as ``subtract``
   * - ``mu_shift``
     - 4
     - step 2^-20
   * - ``leak_shift``
     - 20
     -
   * - ``skew[j]``
     - 0
     - 5-bit two's complement, used clamped to -8 to 8
   * - taps
     - 0
     -

Calibration sequencer
---------------------

While ``CAL_STATUS.busy`` is set, the sequencer owns ``XTC_CTRL.subtract`` and
``XTC_CTRL.adapt`` of every beam and drives both to 0, so that no neighbour's
sweep point is learned. A write of ``XTC_CTRL`` while busy ends with PSLVERR
and changes nothing. A run that was not aborted sets ``subtract`` and
``adapt`` in the ``XTC_CTRL`` register of every beam at the end of its last
busy cycle, after the sweep of the last beam, so both are 1 from the first
cycle in which ``busy`` is low. An abort returns them to their register values
and sets nothing. ``XTC_SKEW`` and the taps are not owned.

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - tap write and an update of the same tap at one edge
     - the written value is taken and that update is lost. Other taps update.
   * - tap write while the neighbour's swap clears its taps
     - the tap stays 0. The write ends with OKAY.
   * - tap write and a restore at one edge
     - the written value is taken
   * - ``subtract`` cleared under traffic
     - outputs whose X1 is in cycle *t* + 1 or later equal y, and the taps
       freeze from E4 in cycle *t* + 1
   * - ``adapt`` and ``subtract`` written together with 1
     - both take effect from cycle *t* + 1
   * - write of ``XTC_CTRL`` while the sequencer is busy
     - PSLVERR, nothing changes

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - property
   * - ``a_ref_with_strobe``
     - a valid aligned reference sample comes with a valid ``eq_i``
   * - ``a_store_read``, ``a_store_write``
     - the store is never read empty or written full
   * - ``a_output_count``
     - after the first S input strobes, every input strobe gives exactly one
       valid ``eq_o`` 8 cycles later
   * - ``a_clear_holds``
     - a neighbour's taps are 0 in every cycle after a cycle with its
       ``settle`` set

Test plan
---------

The unit testbench (``dv/unit/xtc``) drives the canceller with random
neighbour lanes and strobes, and stands in for the beam's own interpolator and
post-equalizer so that every post-equalized sample meets its reference
samples. Its checks are written from this document: the output z, its defect
flag and the cycle it appears in, one tick per strobe, the shared error
against the level rebuilt from the tentative decisions, and the taps where the
rules above fix them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - stimulus and check
   * - ``absent``
     - neighbours not running, written taps and skews at both limits, strobes
       in every cycle or with random gaps: z equals y after S strobes and 8
       cycles, the taps do not move
   * - ``subtract_off``
     - neighbours running, ``adapt`` set and ``subtract`` clear: z equals y and
       the taps do not move
   * - ``clear_write``
     - a neighbour's settling hold clears its taps and a write during it leaves
       them at zero, while the other neighbour's taps are kept
   * - ``filter``
     - neighbours running, fixed taps, skews at both limits, inside them and
       beyond them: z against the reference line, window and filter of this
       document, with the reference samples taken from the reference
       interpolators. At least half of the outputs must stay inside the rails.
   * - ``adapt``
     - neighbours running, taps adapting from random values with
       ``mu_shift`` 8 and ``leak_shift`` 8, random defects on the own
       samples: z and every tap in every cycle, and at least 1,000 tap changes
   * - ``restore``
     - as ``adapt``, with defect holds of 20 to 300 cycles, settling holds
       of 10 to 200 cycles and spans of 20 to 400 cycles with ``adapt_i`` low:
       taps frozen over each hold and span, restored from the older snapshot
       at the rising edge of a defect hold, at least 5 restores
   * - ``neighbours``
     - as ``adapt``, with each neighbour leaving and rejoining, changing mode,
       losing and regaining phase lock and swapping at random, and defect
       flags on its lanes: z and every tap in every cycle, and no reference
       sample while a neighbour is inactive
   * - ``flush``
     - as ``adapt``, with ten flushes of 1 to 3 cycles under traffic: taps
       kept, pipelines, store and decisions started again, outputs and errors
       already in their registers still seen in the flush cycle
   * - ``collide``
     - as ``adapt``, with 300 tap writes at random times, most of them at an
       edge at which the taps also update: the written value is taken

The ``model`` test runs the stimulus of the rows above, selected by its
arguments (both or one neighbour, the beam at 4x or 8x or changing mode with a flush, skews at both limits, at 0 and random and
changed under traffic, ``subtract`` and ``adapt`` in all four settings, holds
and spans with ``adapt_i`` low, neighbour changes, flushes and tap writes under traffic). The testbench writes
the inputs of every cycle to a file, the bit-true model of the canceller gives
the outputs of every cycle, and every output is compared. The model reads the
outputs of the reference interpolators, which the testbench builds with
``nrc_interp`` and the reference path above.

The testbench is built at 5 taps (``dv/unit/xtc``) and again at 3 and 7 taps
(``dv/unit/xtc_taps3`` and ``dv/unit/xtc_taps7``), each with five seeded
``model`` tests against the model at the same tap count. The top-level tests
below run at 5 taps only.

The top-level tests run every beam of ``nrc_rdc4`` on four adjacent tracks of
the channel model. Each test replays all four beams in the bit-true model and
compares the stream and the DAC codes, and it logs every tap read with the
cycle that executed it and compares it with the model's tap of that cycle.
The skew fields centre each neighbour's crosstalk. The channel model gives
the skew *s* as the bits by which the beam picks up a neighbour's place later
than the neighbour reads it, so a channel skew of *s* bits needs a skew field
of -round(*s*).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - stimulus and check
   * - ``top4/xtc_subtract_on``
     - neighbours at -22 dB and 30 dB, ``adapt`` on with ``subtract`` off for
       8,000 bits, then ``subtract`` set: every tap reads 0 and both
       references are present, then after 12,000 bits every neighbour's
       largest tap lies within one tap of the centre and above 0.02
   * - ``top4/xtc_tap_write``
     - as ``xtc_subtract_on`` with both set from the start: 40 tap writes at
       random times, a quarter of them to the upper byte alone, then writes
       with ``adapt`` off that must read back, then 12,000 bits of adaptation
       from the written taps to the same peak check
   * - ``top4/xtc_converge``
     - neighbours at -16 dB and 26 dB, post-equalizer and canceller adapting
       from reset: the peak check after 24,000 bits, the taps of the inner
       beams within a quarter of their norm of those at 20,000 bits, and
       ``BUILD.detect_latency`` read as 82
   * - ``top4/xtc_skew``
     - skew fields of -8, 0 and +8 on channel skews of 8.3, 0.4, -7.6, 7.7,
       -0.35 and -8.4 bits, the peak check after 20,000 bits
   * - ``top4/xtc_neighbour_swap``
     - as ``xtc_tap_write`` without the writes, and after 10,000 bits a swap
       of beam 2 to the bank it runs, with a settling span of 1,023 cycles:
       ``clear_upper`` of beam 1 and ``clear_lower`` of beam 3 set, their
       taps for beam 2 read 0, the lower taps of beam 1 kept, the clear gone
       after the span, and the peak check 10,000 bits later
   * - ``top4/xtc_calibrate``
     - a calibration run with acquisition and a sweep of one point on every
       beam: ``XTC_CTRL`` refused and reading its register value while busy,
       ``subtract`` and ``adapt`` set in every beam after the run, and the
       peak check 12,000 bits later

The rule tests below read four aligned tracks (``top4_xtc_rules*.json``) at
30 dB with each neighbour at -22 dB, a channel on which every beam holds lock
with the reset values of the lock fields. Every skew field is left at 0 and
both enables are set before the beams start. A tap check that needs frozen
taps reads every tap of the bank twice, at least 800 cycles apart, and
requires the same values, while a check of learning taps requires at least
one tap to change. A dropout falls to 10 % of the amplitude in the AFE model
for about 1,000 bits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - stimulus and check
   * - ``top4/xtc_neighbour_dropout``
     - dropout of beam 2 after 6,000 bits: the taps that beams 1 and 3 hold
       for it stay frozen and not zero during the defect, ``present_upper`` of
       beam 1 and ``present_lower`` of beam 3 stay set, the taps of beam 1 for
       beam 0 keep learning, and the frozen taps learn again after the defect
   * - ``top4/xtc_own_dropout``
     - dropout of beam 1 right after writes of its two centre taps. The
       defect must rise within 128 cycles of the first write, so the restore
       gives the written values. Every tap of beam 1 stays frozen during the
       defect and learns again after it
   * - ``top4/xtc_neighbour_enable``
     - beam 2 disabled for about 1,000 bits: the present bits for it in beams
       1 and 3 clear, their taps for it and the taps of beam 2 stay frozen and
       not zero, and beam 1 keeps learning beam 0. Once beam 2 is enabled and
       phase-locked the present bits are set and the taps learn again
   * - ``top4/xtc_neighbour_mode``
     - beam 2 swapped to 8x with the bank it runs and a settling span of
       1,023 cycles: ``clear_upper`` of beam 1 and ``clear_lower`` of beam 3
       set and their taps for beam 2 read 0. After the hold no reference is
       present, those taps stay 0 for 1,500 bits and beam 2 keeps its own taps
       frozen. Swapped back to 4x, beam 2 rejoins and the taps for it are no
       longer zero 4,000 bits later
   * - ``top4/xtc_reset_core``
     - core reset after 5,000 bits with ``mu_shift`` 5 and ``leak_shift`` 18.
       The traces up to the reset are compared with the model while the core
       is held, then the replay starts again from the reset state. A read of
       ``XTC_CTRL`` in reset ends with PSLVERR, a read that meets the release
       gives the reset value or PSLVERR, and every canceller register of
       every beam reads its reset value. The beams are set up again, learn
       from zero taps and frame their own tracks
   * - ``top4/xtc_reset_bus``
     - bus reset after 5,000 bits while writes of two ``XTC_CTRL`` values to
       beam 3 are in flight, with a tap read of beam 1 in the first bus cycle
       after the release: the read ends with OKAY, beam 3 holds one of the two
       values, the other settings and the present bits are kept, and every
       bank keeps learning
   * - ``top4/xtc_detect_latency_4x``, ``_8x``
     - every beam at 4x or 8x with the canceller on. Probes on
       ``nrc_posteq.eq_o`` and ``nrc_sova.bit_o`` count strobes and bits from
       each flush. Every bit must leave 3 cycles after a post-equalized
       strobe, at a distance equal to ``BUILD.detect_latency`` in every beam
