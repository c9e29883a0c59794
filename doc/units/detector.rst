Viterbi detector and soft-output unit
=====================================

The detector turns post-equalized strobes into one hard bit, one 6-bit LLR and
one erasure flag per strobe, at a constant latency of ``L`` strobes. It also
gives tentative decisions at depth 8 to the post-equalizer. Two modules share
the work. ``nrc_viterbi`` forms branch metrics, pairs strobes, runs a radix-4
add-compare-select (ACS) over a pruned memory-4 trellis, picks the best state
and gives the tentative decisions. ``nrc_sova`` holds the register-exchange
path memory with reliabilities, applies the run-length guard, formats LLRs,
applies the erasure span and re-serializes the result to one bit per strobe.

Everything below is defined on the sequence of strobes received since the last
flush or reset. Strobe ``n`` is the ``n``-th cycle (counting from 0) in which
``eq_i.valid`` is high and ``flush_i`` is low. The bits, reliabilities and LLRs
do not depend on how the strobes are spaced in time. Only the cycle in which a
result leaves does.

Parameters
----------

The values are localparams of ``nrc_detect_pkg``.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``NUM_STATES``
     - 10
     - trellis states
   * - ``PATH_DEPTH`` (D)
     - 48
     - path memory depth in bits
   * - ``PIPE_DEPTH`` (F)
     - 15
     - fixed pipeline depth in cycles
   * - ``DETECT_LATENCY`` (L)
     - 64
     - latency in strobes, L = D + F + 1
   * - ``PM_W``
     - 14
     - path metric width (unsigned, modulo 2^14)
   * - ``BM_W``
     - 9
     - branch metric of one strobe
   * - ``BM4_W``
     - 10
     - radix-4 branch metric
   * - ``ERR_CLIP``
     - 63
     - clip of the sample error magnitude
   * - ``BM_SHIFT``
     - 3
     - right shift of the squared error
   * - ``REL_W``
     - 8
     - reliability width, ``REL_MAX`` = 255
   * - ``SOVA_WR`` (W_r)
     - 28
     - reliability update window (from ``nrc_pkg``)
   * - ``TENTATIVE_DEPTH``
     - 8
     - tentative decision depth (from ``nrc_pkg``)

The path memory ``nrc_sova_memory`` takes its depth from the parameter
``DEPTH``, which defaults to ``PATH_DEPTH``. An even depth of at least 4 can be
set when the path memory is laid out on its own at a reduced size. ``nrc_sova``
always builds it at the default, because the output stage and the latency L
assume D.

Ports
-----

Both modules run on ``clk_i`` with the active-low asynchronous reset
``rst_ni``. The beam connects the same ``eq_sample_t`` and ``flush_i`` to both.

``nrc_viterbi``

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk_i``, ``rst_ni``, ``flush_i``
     - in
     - logic
     - clock, reset, synchronous flush
   * - ``target_i``
     - in
     - ``target_cfg_t``
     - target taps and minimum run
   * - ``eq_i``
     - in
     - ``eq_sample_t``
     - post-equalized strobes
   * - ``tentative_o``
     - out
     - ``tentative_t``
     - tentative decisions, one per strobe in order
   * - ``step_o``
     - out
     - ``acs_step_t``
     - ACS decisions and candidate differences per radix-4 step
   * - ``best_o``
     - out
     - ``best_state_t``
     - best state per radix-4 step

``nrc_sova``

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk_i``, ``rst_ni``, ``flush_i``
     - in
     - logic
     - clock, reset, synchronous flush
   * - ``target_i``
     - in
     - ``target_cfg_t``
     - minimum run
   * - ``cfg_i``
     - in
     - ``sova_cfg_t``
     - LLR scale and erasure guards
   * - ``eq_i``
     - in
     - ``eq_sample_t``
     - strobes (valid and defect are used)
   * - ``reacquire_i``
     - in
     - logic
     - the beam's loops are reacquiring, sampled with every strobe
   * - ``step_i``
     - in
     - ``acs_step_t``
     - from ``nrc_viterbi``
   * - ``best_i``
     - in
     - ``best_state_t``
     - from ``nrc_viterbi``
   * - ``bit_o``
     - out
     - ``soft_bit_t``
     - bit, LLR, erasure and defect flag, one per strobe

``acs_step_t`` and ``best_state_t`` are defined in ``nrc_detect_pkg`` and are
internal to the pair. ``target_i`` and ``cfg_i`` must only change while
``flush_i`` is asserted or the beam is disabled.

Target and levels
-----------------

The target taps ``tap_a``, ``tap_b`` and ``tap_c`` are unsigned integers from 0
to 15. With ``five_tap`` clear the tap vector is (t0, t1, t2, t3, t4) =
(a, b, b, a, 0), and with ``five_tap`` set it is (a, b, c, b, a). The bit
alignment is the one of the post-equalizer. The noiseless sample of strobe
``k`` is

.. math::

   y_k = 4 \sum_{i=0}^{4} t_i (2 b_{k-i} - 1)

so a 4-tap target is a 5-tap window with a zero last tap. A branch is labelled
by the five bits (b_{k-4}, b_{k-3}, b_{k-2}, b_{k-1}, b_k), written as a 5-bit
number with b_{k-4} as its most significant bit, and its level is the value of
y_k above. Levels lie in -300 to 300.

Trellis
-------

A state is the four newest bits (b_{k-3}, b_{k-2}, b_{k-1}, b_k), written with
b_{k-3} as its most significant bit. A bit sequence is allowed when every run
that is bounded by a different bit on both sides has at least ``r`` bits, with
``r`` = 2 when ``min_run3`` is clear and ``r`` = 3 when it is set. Runs at the
two ends of a window are not checked. States and branches are the allowed
4-bit and 5-bit windows. There are 10 states and 16 branches for ``r`` = 2.
For ``r`` = 3 the states 0110 and 1001 are disabled with every branch and
radix-4 path that passes through them.

States are numbered in increasing order of their 4-bit value.

.. list-table::
   :header-rows: 1

   * - index
     - state
     - radix-4 predecessors (slot 0, 1, 2)
     - disabled for r = 3
   * - 0
     - 0000
     - 0, 5, 7
     -
   * - 1
     - 0001
     - 0, 5, 7
     -
   * - 2
     - 0011
     - 0, 5, 7
     - slot 2
   * - 3
     - 0110
     - 1, 6
     - state
   * - 4
     - 0111
     - 1, 6
     - slot 1
   * - 5
     - 1000
     - 3, 8
     - slot 0
   * - 6
     - 1001
     - 3, 8
     - state
   * - 7
     - 1100
     - 2, 4, 9
     - slot 0
   * - 8
     - 1110
     - 2, 4, 9
     -
   * - 9
     - 1111
     - 2, 4, 9
     -

A radix-4 step ``j`` consumes strobes 2j and 2j+1. A candidate of state ``s``
from predecessor ``p`` is the 6-bit path z = 4p + (s mod 4), which is the state
``p`` followed by the bits b_{2j} = bit 1 of ``s`` and b_{2j+1} = bit 0 of
``s``. It is enabled when every run of z bounded on both sides has at least
``r`` bits. The predecessors of each state are placed in slots in increasing
index order, as in the table. Slots that do not exist are disabled.

Branch metrics
--------------

For a strobe with sample ``y`` (``eq_i.sample``, 8-bit two's complement) and a
branch with level ``lv``, the error is e = y - lv. Its magnitude is clipped to
``ERR_CLIP`` and squared, and the branch metric is

.. math::

   \mathrm{BM}(y, \mathit{lv}) = \left\lfloor \frac{\min(|y - \mathit{lv}|, 63)^2}{8} \right\rfloor

which lies in 0 to 496. The radix-4 branch metric of candidate z in step ``j``
is

.. math::

   \mathrm{BM4}_j(z) = \mathrm{BM}(y_{2j}, \mathit{lv}(z \gg 1)) + \mathrm{BM}(y_{2j+1}, \mathit{lv}(z \bmod 32))

which lies in 0 to 992. Here z >> 1 is the branch (p, bit 1 of s) and z mod 32
the branch ending in ``s``.

Add-compare-select
------------------

Every path metric is 0 after reset and after a flush. In step ``j`` each
enabled state ``s`` forms the candidate metric c = PM(p) + BM4_j(z) of every
enabled slot and keeps the smallest. On a tie the lowest slot wins. The new
path metric is the winning candidate metric. The winning slot is the decision
of ``s`` in step ``j``.

In hardware the metrics are unsigned modulo 2^14 and never renormalized. Two
candidates are compared through the sign of the difference
(PM(p_i) - PM(p_j)) + (BM4(z_i) - BM4(z_j)) taken modulo 2^14 as a signed
number. The branch-metric differences are formed in the feed-forward pipeline,
so each compare is one carry-save level and one carry chain. Because the bound
below holds, this gives exactly the result of the same recursion on unbounded
integers, and a reference model can use unbounded integers throughout.

Path metric width
-----------------

Every allowed state can be reached from every allowed state by a path of
exactly ``q`` radix-4 steps, with ``q`` = 3 for r = 2 and ``q`` = 4 for r = 3.
The smallest metric never decreases and a radix-4 branch metric is at most 992,
so after any step the spread between two enabled path metrics is at most

.. math::

   S = q \cdot 992 \le 3968

This also holds during the first ``q`` steps after a flush, because every
metric starts at 0. Two candidates of one state differ by at most S + 992 =
4960, which must be below 2^(PM_W - 1). With ``PM_W`` = 14 the limit is 8192.
With 13 bits it would be 4096, which is too small. The RTL asserts that the
spread of the enabled metrics never exceeds 3968.

Best state
----------

After each step the best state is the enabled state with the smallest path
metric. On a tie the lowest state index wins. A pipelined tree of modulo
compares forms it in four cycles.

Tentative decisions
-------------------

The survivor of a state is the bit sequence of the winning path that ends in
it. Survivor positions are counted from the newest bit at position 0, which
after step ``j`` is b_{2j+1}. The tentative decisions of step ``j`` are the
bits at positions 9 and 8 of the best state's survivor, which are b_{2j-8} and
b_{2j-7}, in that order. Steps 0 to 3 give none, so the first
tentative decision after a flush is for strobe 0, and every strobe gets exactly
one, in order.

``tentative_o.valid`` is high for one cycle per decision. The decision for an
even strobe ``k`` leaves 12 cycles after strobe k + 9 arrives, and the decision
for an odd strobe ``k`` leaves 13 cycles after strobe k + 8 arrives.
With strobes at one per cycle the decision for strobe ``k`` leaves 21 cycles
after strobe ``k`` itself, so at most 22 strobes (``k`` included) have arrived
without their decision when it leaves. The post-equalizer's pairing FIFO of 32
entries covers this.

Soft-output path memory
-----------------------

Each state holds D = 48 survivor bits and one reliability per bit. Position 0
is the newest. In step ``j`` an enabled state ``s`` with winning slot ``w``
(predecessor ``p_w``) takes the survivor of ``p_w`` shifted by two positions,
with bit 1 of ``s`` at position 1 and bit 0 of ``s`` at position 0. Positions
0 and 1 get reliability ``REL_MAX`` = 255.

For every other enabled slot ``l`` of ``s`` (a losing candidate) the metric
difference is

.. math::

   \Delta_l = \min(c_l - c_w, 255)

which is never negative. For each position ``n`` from 2 to W_r - 1 = 27 the
new reliability is the minimum of the reliability that the winner's survivor
held at position n - 2 and of every Delta_l whose losing predecessor's survivor
held a different bit at position n - 2. For positions 28 to 47 the reliability
is copied from position n - 2 of the winner's survivor. All values come from
the survivors as they were before step ``j``. Disabled states keep no meaningful
survivor and are never read.

Bit and reliability leave at depth D. After step ``j`` the survivor of the best
state (as defined above for step ``j``) gives bit b_{2j-46} at position 47 and
b_{2j-45} at position 46, each with its reliability. Steps 0 to 22 give nothing.
Bits leave in order, the older one first.

Run-length guard
----------------

The guard sees the bits from the path memory in order and keeps the last bit it
gave out and the length of its current run. After a flush the last bit is 0 and
the run is counted as long enough. A bit that differs from the last bit while
the current run is shorter than ``r`` would close a run that is too short. It
is flipped to equal the last bit and its reliability is set to 0. Any other bit
passes unchanged. The output therefore has no run shorter than ``r`` except
possibly the first run after a flush.

LLR and erasure
---------------

The LLR magnitude is

.. math::

   m = \min\left(31, \left\lfloor \frac{\mathit{rel} \cdot \mathtt{llr\_scale}}{16} \right\rfloor\right)

and the LLR is +m for bit 0 and -m for bit 1, as 6-bit two's complement.

A strobe is unreliable when ``eq_i.defect`` or ``reacquire_i`` is 1 in the
cycle in which the strobe arrives on ``eq_i``. Bit ``k`` is erased when any
strobe from k - ``guard_post`` to k + ``guard_pre`` was unreliable. Strobes
before strobe 0 count as reliable. An erased bit has LLR 0 and ``erasure``
set. ``bit_o.defect`` is ``eq_i.defect`` of strobe ``k`` itself and does not
follow ``reacquire_i``. The hard bit is not changed by an erasure.

The beam drives ``reacquire_i`` from its reacquisition flag or its fade flag
(see the document *Beam datapath*). The first is set when the timing loop
loses phase lock or the front end releases its loops after a hold budget, and
cleared when every enabled loop is locked again. The second is set while the
gain code stands above its baseline and the LMS error is high, over a fade
that leaves the loops locked. The guards therefore apply to a reacquisition
span in the same way as to a defect span, and the two spans merge where they
meet or overlap.

Latency and output timing
-------------------------

Bit ``k`` leaves on ``bit_o`` exactly 2 cycles after strobe k + L arrives, with
L = 64. Strobes 0 to L - 1 after a flush give no output, and every later strobe
gives exactly one. The latency holds for any spacing of strobes, including
bursts at one per cycle.

In ``nrc_rdc4`` the crosstalk canceller sits in front of the detector, and
``nrc_sova`` is built with ``TICKED`` = 1 and ``LATENCY`` = 82 (the document
*Inter-track crosstalk canceller*, section Detection latency). Its input
``tick_i`` carries the canceller's ``tick_o``, one pulse per post-equalized
sample, and bit ``k`` leaves exactly 2 cycles after tick k + L. Ticks 0 to
L - 1 after a flush give no output. The detector itself, the unreliable and
defect flags and the erasure rule above still follow the strobes on
``eq_i``. Bit ``k`` is released only after strobe k + 63 has arrived on
``eq_i``, so every guard is complete. With ``TICKED`` = 0 (``nrc_rdc1``),
``tick_i`` is not used and L is 64.

The older bit of a step can be read from the re-serializer F = 15 cycles after
the cycle in which the strobe that completes the step arrives, and the newer
bit one cycle later. A strobe can arrive every cycle, so the bit is ready when
strobe k + L arrives because L is at least D + F + 1. The extra strobe covers
the pair buffer. L is also at least 64, so the largest ``guard_pre`` (63) never
looks beyond the strobes already received.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - input register, error, clipped square
     - 3
   * - radix-4 sum, branch-metric differences
     - 2
   * - ACS (two-cycle recursion)
     - 2
   * - best-state tree (reliability differences and path memory update run alongside)
     - 4
   * - output selection, guard, LLR scaling, LLR sign
     - 4

Flush and reset
---------------

``flush_i`` and ``rst_ni`` clear the path metrics to 0, every pipeline valid,
the pair parity, the step counters, the guard, the strobe counter, the
unreliable-strobe and defect histories and the re-serializer. A strobe in a cycle with ``flush_i`` high is
dropped, and the first strobe after it is strobe 0. Results already in the
output registers in the flush cycle are still visible in that cycle. From the
next cycle no result of the earlier strobes appears. The survivor registers are
not cleared, because their old contents only reach positions that are never
read out. Settings are not affected by a flush.

Assertions
----------

The RTL carries these concurrent assertions, which run in every simulation.

.. list-table::
   :header-rows: 1

   * - assertion
     - module
     - property
   * - ``metric_spread``
     - ``nrc_viterbi_acs``
     - the spread of the enabled path metrics is at most 3968
   * - ``single_winner``
     - ``nrc_viterbi_acs``
     - every enabled state has exactly one winning slot
   * - ``step_spacing``, ``pair_spacing``
     - ``nrc_viterbi_acs``, ``nrc_viterbi_bm``
     - radix-4 steps are at least two cycles apart
   * - ``read_aligned``
     - ``nrc_sova_memory``
     - the best state is applied to the path memory of its own step
   * - ``bit_ready``, ``no_overflow``
     - ``nrc_sova_output``
     - the re-serializer is never read empty or written full
   * - ``bit_per_strobe``, ``constant_latency``
     - ``nrc_sova_output``
     - a bit leaves exactly 2 cycles after every strobe from strobe L on, and at no other time
   * - ``run_two``, ``run_three``
     - ``nrc_sova_output``
     - no interior run at the output is shorter than the minimum run
   * - ``unreliable_erased``
     - ``nrc_sova_output``
     - a bit whose own strobe was unreliable leaves erased
   * - ``erased_llr_zero``, ``defect_erased``
     - ``nrc_sova_output``
     - an erased bit has LLR 0, and a bit with ``defect`` set is erased

Register defaults
-----------------

.. list-table::
   :header-rows: 1

   * - register field
     - default
     - reason
   * - TARGET.tap_a, tap_b, tap_c
     - 3, 4, 0
     - PR(3,4,4,3)
   * - TARGET.five_tap
     - 0
     - 4-tap target
   * - TARGET.min_run3
     - 1
     - minimum run 3
   * - SOVA.llr_scale
     - 2
     - reliability 248 and above saturates
   * - SOVA.guard_pre
     - 16
     - covers the defect detection delay and the delay of a lock loss
   * - SOVA.guard_post
     - 8
     - covers recovery after the flag falls
   * - BUILD[15:8]
     - 64
     - detection latency L in strobes
