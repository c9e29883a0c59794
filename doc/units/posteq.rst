Adaptive post-equalizer (nrc_posteq)
====================================

The post-equalizer is an 11-tap finite impulse response filter on the strobed
samples of one beam. It shapes the interpolator output towards the partial
response target, so that its output is in the units of the detector's levels.
The coefficients adapt by least mean squares. The error of each output sample
is its distance from the target level rebuilt from the detector's tentative
decisions at depth 8. Every output sample gets exactly one tentative decision,
later and in order, so the unit keeps its outputs and input samples in a small
FIFO and pairs each error with its input window by order. It never assumes a
detector latency in cycles.

Adaptation stops during a hold, while it is disabled and while the beam does
not qualify it on ``adapt_i``. The beam sets that level only once every enabled
loop is locked and no reacquisition span or fade is open, because
decision-directed adaptation on the decisions of a beam that is still pulling
in, or that reads a weak signal or noise, can settle on a wrong equalizer that
its own decisions then support. The coefficients are kept in snapshots, and the
rising edge of a defect hold restores the snapshot taken before the defect
began.

Everything below is defined cycle by cycle on the rising edges of ``clk_i``.
A name with the suffix ``_q`` is a register, and its value in a cycle is the
value it took at the edge that opened that cycle. A primed name (``x'``) is
the value it takes at the edge that closes the cycle.

Parameters
----------

The tap count ``TAPS`` defaults to ``POSTEQ_TAPS`` (11), and the rest of this
document describes that value. A smaller count, from 1 to 10, is set only when
the unit is laid out on its own at a reduced size. The width of ``coef_o``
follows it, taps 0 to TAPS - 1 take their initial values from
``cfg_i.coef_init``, and the adder tree keeps its three levels and its latency,
with missing terms taken as zero.

``EXTERNAL_ERROR`` is 0 in ``nrc_rdc1`` and 1 in ``nrc_rdc4``, where the
crosstalk canceller forms the error (section External error).

Ports
-----

All ports are in the core clock domain. Types are from ``nrc_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 25 45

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
     - synchronous clear of the datapath, reload of the coefficients
   * - ``cfg_i``
     - in
     - ``lms_cfg_t``
     - adaptation enable, step size and leakage shifts, initial coefficients
   * - ``target_i``
     - in
     - ``target_cfg_t``
     - target taps
   * - ``hold_i``
     - in
     - ``hold_t``
     - defect and settling holds
   * - ``adapt_i``
     - in
     - logic
     - adaptation qualified by the beam's lock state
   * - ``strobe_i``
     - in
     - ``strobe_t``
     - one interpolated sample per valid cycle
   * - ``tentative_i``
     - in
     - ``tentative_t``
     - one tentative decision per output sample, in order
   * - ``error_i``
     - in
     - ``lms_error_t``
     - the canceller's error, one per output sample, in order (used only with
       ``EXTERNAL_ERROR`` = 1)
   * - ``eq_o``
     - out
     - ``eq_sample_t``
     - one post-equalized sample per strobe
   * - ``error_o``
     - out
     - ``lms_error_t``
     - ``error_q`` with ``valid`` set while it holds a new error (stage E2)
   * - ``coef_o``
     - out
     - ``posteq_coef_t [11]``
     - current coefficients

Notation and formats
--------------------

All values are integers. ``x >> s`` is an arithmetic shift to the right, which
rounds towards minus infinity, and ``x << s`` multiplies by 2^s.
``clamp(x, lo, hi)`` limits ``x`` to the closed range. Strobe samples are
10-bit two's complement. For a sample ``x``, ``xh`` = x >> 5 is its signed
upper part (-16 to 15) and ``xl`` = x - 32 xh its unsigned lower part (0 to
31).

Each tap ``i`` (0 to 10) has a 32-bit signed accumulator ``acc_q[i]``. Its
coefficient is c_i = acc_q[i] >> 16, a 16-bit two's complement value with 14
fraction bits (0x4000 is 1.0), and ``coef_o[i]`` = c_i in every cycle.

Filter
------

A strobe that arrives in cycle s (``strobe_i.valid`` = 1) enters the sample
window ``window_q``, whose element 0 is the newest sample. Tap ``i`` multiplies
the sample that arrived ``i`` strobes earlier.

   window_q[0]' = strobe_i.sample, window_q[i]' = window_q[i-1] for i = 1 to 10

The window shifts only on valid strobes. The pipeline below has one valid bit
per stage, which moves one stage in every cycle. The data registers of a stage
load only when the valid bit entering that stage is 1, and they keep their
values otherwise. The sample and defect flag of the strobe travel with it.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - stage
     - register
     - value loaded
   * - F1
     - ``filter_sample_q[1]``, ``filter_defect_q[1]``
     - the strobe (in cycle s, together with the window shift)
   * - F2
     - ``partial_high_q[i]``, ``partial_low_q[i]``
     - c_i x xh and c_i x xl of window_q[i], with c_i of cycle s + 1
   * - F3
     - ``product_q[i]``
     - (partial_high_q[i] << 5) + partial_low_q[i]
   * - F4
     - ``pair_sum_q[0..5]``
     - p0 + p1, p2 + p3, p4 + p5, p6 + p7, p8 + p9, p10 (p = ``product_q``)
   * - F5
     - ``quad_sum_q[0..2]``
     - pair sums 0 + 1, 2 + 3, 4 + 5
   * - F6
     - ``octet_sum_q[0..1]``
     - quad sums 0 + 1, quad sum 2
   * - F7
     - ``filter_sum_q``
     - octet sums 0 + 1
   * - F8
     - ``eq_o``
     - sample = clamp((filter_sum_q + 8192) >> 14, -128, 127), the strobe's defect
       flag, valid 1

The sums are exact (``filter_sum_q`` fits 30 bits), so

   y_k = clamp(floor((sum over i of c_i x_{k-i}) / 2^14 + 1/2), -128, 127)

and ``eq_o.valid`` is high in cycle s + 8 for a strobe in cycle s. The
coefficients are sampled in cycle s + 1. ``eq_o.sample`` and ``eq_o.defect``
keep their values in cycles without a valid output. The output is in the units
of the target levels, level = 4 x sum of t_i (2 b_i - 1).

Pairing FIFO
------------

At the edge at which ``eq_o`` is loaded with a valid sample, the entry
(sample x_k, output y_k, defect flag d_k) is written into a FIFO of 32
entries. In a cycle with ``tentative_i.valid`` = 1 the oldest entry is read
and removed. A read and a write can happen in the same cycle. The detector
must deliver the decision of every output sample while at most 32 output
samples are waiting, which the detector specification meets with a wide
margin. A read of an empty FIFO or a write into a full one is a contract
violation, which an assertion reports. The read is then ignored, or the write
is dropped. A write into a full FIFO in a cycle with a read is accepted.

Error
-----

The tentative decision for output sample k is b_k. The unit keeps the
four previous decisions in ``bits_q`` (b_{k-1} to b_{k-4}) and the samples of
the entries already read in ``decision_window_q``, element 0 the newest. Let s_j =
2 b_{k-j} - 1, and a, b, c the unsigned target taps.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``target_i.five_tap``
     - level
   * - 0
     - 4 (a (s_0 + s_3) + b (s_1 + s_2))
   * - 1
     - 4 (a (s_0 + s_4) + b (s_1 + s_3) + c s_2)

This is the target level of the bit alignment convention. A read in cycle t
starts the error pipeline, whose valid bits and data registers follow the
rules of the filter pipeline.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - stage
     - register
     - value loaded
   * - E1
     - ``paired_sample_q``, ``error_defect_q[1]``, ``paired_level_q``
     - y_k, d_k and the level above (in cycle t). In the same cycle
       ``bits_q`` shifts in b_k and ``decision_window_q`` shifts in x_k.
   * - E2
     - ``error_q``, ``error_window_q[i]``, ``error_defect_q[2]``
     - e_k = paired_level_q - paired_sample_q (signed 10-bit) and the window ``decision_window_q``, which
       now holds x_k to x_{k-10}
   * - E3
     - ``error_partial_high_q[i]``, ``error_partial_low_q[i]``
     - e_k x xh and e_k x xl of error_window_q[i]
   * - E4
     - ``update_term_q[i]``
     - (((error_partial_high_q[i] << 5) + error_partial_low_q[i]) << 14) >> ``mu_shift``
   * - E5
     - ``acc_q[i]``
     - the update below, in cycle t + 4

``error_o.value`` is ``error_q`` and ``error_o.valid`` is ``error_valid_q[2]``,
so e_k is on ``error_o`` for one cycle, two cycles after the read. The beam
uses it for its fade flag.

Because ``decision_window_q`` and the filter window shift in the same order, the window
in stage E2 is the one that produced y_k, and the error is independent of
the spacing of strobes and decisions.

Coefficient update
------------------

A leak register ``leak_q[i]`` is loaded in every cycle.

   leak_q[i]' = acc_q[i] >> ``leak_shift`` when ``leak_shift`` is not 0, and 0
   when it is 0

The update is frozen in a cycle when ``freeze`` = ~lms_en | ~adapt_i |
hold_i.defect | hold_i.settle | error_defect_q[4] is 1, where ``error_defect_q[4]`` is the defect flag of the
sample in stage E4. The previous defect hold is kept in ``hold_q``
(``hold_q'`` = hold_i.defect). The first row that applies sets the next value
of every accumulator.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - acc_q[i]'
   * - ``flush_i`` or ``init_q``
     - coef_init[i] << 16
   * - hold_i.defect = 1 and hold_q = 0 (restore)
     - snap_old_q[i] << 16
   * - E4 valid and ``freeze`` = 0
     - clamp(acc_q[i] + update_term_q[i] - leak_q[i], -2^31, 2^31 - 1)
   * - otherwise
     - acc_q[i]

In real terms the update is c += 2^-(mu_shift + 16) e x with e in level units
and x in sample units, and c -= 2^-leak_shift c. The error is the target
level less the output, so the update descends the squared error. The leak reads
the accumulator of the previous cycle, which differs from the current one only
when the accumulator changed at the edge between them.

``init_q`` is 1 after reset and 0 from the first edge after it, so the
accumulators load ``coef_init`` at the first edge after reset and at the edge
that closes every cycle with ``flush_i``. A disabled beam is held in flush, so its coefficients follow
``coef_init`` until it is enabled.

Snapshots
---------

``snap_new_q[i]`` and ``snap_old_q[i]`` are 16-bit coefficients. A 7-bit
counter ``snap_count_q`` adds 1 in every cycle. In a cycle in which it is 127
and hold_i.defect and hold_q are both 0, snap_old_q takes snap_new_q and
snap_new_q takes c_i. ``flush_i`` and ``init_q`` load both with
``coef_init``. The restored snapshot was therefore taken at least 128 cycles
before the defect hold rose, which is longer than the front end's detection
delay at its default settings.

Reset and flush
---------------

A reset clears every register to 0, except ``init_q``, which is set to 1.
``flush_i`` clears the windows, ``bits_q``, the FIFO, every valid bit,
``hold_q``, ``snap_count_q`` and ``eq_o``, and loads the accumulators and
snapshots as above. The other pipeline data registers keep their contents,
because each stage is written before its valid bit reaches the next one. The
outputs are therefore 0 with ``eq_o.valid`` low during and after a flush, until
the next strobe has passed the pipeline.

External error
--------------

With ``EXTERNAL_ERROR`` = 1 the unit forms no error of its own and ignores
``tentative_i``. The canceller subtracts its estimate from the output y and
forms the error from its own output z (the document *Inter-track crosstalk
canceller*), so ``error_i.value`` is level - z. Every output sample gets
exactly one error, later and in order, so the pairing works as above with
``error_i.valid`` in place of ``tentative_i.valid``. The FIFO has 64 entries,
because the error arrives up to S + P + 34 strobes after its output sample.

A read in cycle t loads ``error_i.value`` into the place of the level of E1,
with 0 in the place of y, so E2 loads ``error_q`` with ``error_i.value``.
``bits_q`` is not used. E3 to E5 and every rule of the coefficient update are
unchanged, so the update is w += 2^-(mu_shift + 16) (level - z) x, which is
w -= 2^-(mu_shift + 16) e x with e = z - level. The coefficients change at the
edge that closes cycle t + 4.

Register defaults
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - field
     - default
     - note
   * - ``lms_en``
     - 1
     -
   * - ``mu_shift``
     - 4
     - step 2^-20
   * - ``leak_shift``
     - 20
     -
   * - ``coef_init[5]``
     - 0x4000
     - 1.0 on the middle tap, so the filter delays by 5 strobes
   * - ``coef_init[i]``, i not 5
     - 0
     -

Test plan
---------

The detector unit testbench (``dv/unit/detector``) closes the post-equalizer and the detector
through the tentative decisions when ``+posteq=1`` is given. ``dv/unit/detector/loop_model.py``
chains the bit-true models of both, and ``eq_o`` and every soft bit are compared in every
cycle.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``posteq_loop_mixed``
     - random gaps of 1 to 5 cycles after a quarter of the strobes, defects
   * - ``posteq_loop_burst``
     - a strobe in every cycle, ``mu_shift`` 2
   * - ``posteq_loop_flush``
     - a flush under traffic, ``leak_shift`` 6
   * - ``posteq_loop_rails``
     - uniform samples in every cycle, ``mu_shift`` 0 and ``leak_shift`` 0, so the
       accumulators reach both limits of the update clamp and about half of the outputs
       saturate at 127 or -128
