Pre-equalizer (nrc_preeq)
=========================

The pre-equalizer is a finite impulse response filter on the raw ADC samples of
one beam. It contains 34 radix-4 Booth partial-product generators and two
carry-save (Wallace) trees. At 4x each tree sums the 17 taps of one of the two
output samples of a cycle. At 8x the generators serve the 33 taps of one
decimating output per cycle, and the carry-save results of the two trees are
merged before the single carry-propagate adder. The unit delivers 4 samples per
channel bit in both modes. Coefficients are held in two banks, a shadow bank
written by the register bank and an active bank used by the datapath, which are
exchanged by a swap command.

Ports
-----

All ports are in the core clock domain. Types are from ``nrc_pkg``.

.. list-table::
   :header-rows: 1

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
     - synchronous clear of the datapath
   * - ``cfg_i``
     - in
     - ``peq_cfg_t``
     - ``afe_latency`` and ``settle_span``
   * - ``mode_req_i``
     - in
     - ``osr_mode_e``
     - requested mode, taken at the next swap
   * - ``coef_write_i``
     - in
     - ``peq_coef_write_t``
     - shadow bank write
   * - ``swap_i``
     - in
     - ``peq_swap_t``
     - swap request and the cutoff code that goes with it
   * - ``adc_i``
     - in
     - ``adc_pair_t``
     - sample pair from the ADC input register
   * - ``defect_i``
     - in
     - logic
     - defect flag of the pair on ``adc_i``
   * - ``lanes_o``
     - out
     - ``peq_lanes_t``
     - pre-equalized samples, registered
   * - ``cutoff_code_o``
     - out
     - logic [3:0]
     - anti-alias cutoff code, registered
   * - ``settle_o``
     - out
     - logic
     - settling hold for the timing and LMS loops
   * - ``mode_flush_o``
     - out
     - logic
     - one-cycle pulse with the first sample of a new mode
   * - ``shadow_coef_o``
     - out
     - ``peq_coef_t [33]``
     - shadow bank, index order
   * - ``active_coef_o``
     - out
     - ``peq_coef_t [33]``
     - active bank, index order
   * - ``status_o``
     - out
     - ``peq_status_t``
     - active bank, active mode, swap pending, cutoff code

Notation
--------

Cycle *t* is the clock period that begins with rising edge *t*. A signal
"in cycle *t*" is its value between edge *t* and edge *t*\ +1, and a register
"updated at the end of cycle *t*" shows the new value from cycle *t*\ +1 on.

The input stream is numbered in ADC samples. The pair on ``adc_i`` in cycle *t*
carries ``x[2t] = adc_i[0]`` and ``x[2t+1] = adc_i[1]``, both 8-bit two's
complement. Coefficients ``c[k]``, k = 0 to 32, are 10-bit two's complement with
8 fractional bits, so 256 is a gain of one. Index 0 is the tap applied to the
newest sample of the window.

Filter
------

Each output is formed from the window of the cycle whose pair is on ``adc_i``.
The windows are:

.. list-table::
   :header-rows: 1

   * - mode
     - output
     - accumulator
   * - 4x
     - ``lanes_o.sample[0]``
     - ``A0(t) = sum over k = 0..16 of c[k] * x[2t - k]``
   * - 4x
     - ``lanes_o.sample[1]``
     - ``A1(t) = sum over k = 0..16 of c[k] * x[2t + 1 - k]``
   * - 8x
     - ``lanes_o.sample[0]``
     - ``A0(t) = sum over k = 0..32 of c[k] * x[2t + 1 - k]``

At 4x coefficients 17 to 32 are not used. At 8x the output is decimated by two
and is aligned to the later sample of the pair, so both samples of a pair reach
the output of the same cycle. At 8x ``lanes_o.sample[1]`` is zero.

Every product and sum is exact. Each accumulator value is then rounded and
saturated as follows (``>>>`` is an arithmetic shift, that is floor division by
256):

.. code-block:: text

   r = (A + 128) >>> 8
   y = min(max(r, -512), 511)

``y`` is the 10-bit two's complement output, in ADC LSB. Halves are rounded
towards plus infinity (for example A = -128 gives 0 and A = -129 gives -1).

The samples ``x[n]`` in a window come from the pairs of the current history.
The history is cleared by reset, by ``flush_i`` and by a mode change. A sample
of a pair that entered before the last clear counts as zero. In detail, the
pair of cycle *u* is replaced by zeros in the window of cycle *t* when any of
these happened in a cycle *v* with *u* <= *v* < *t*:

* ``flush_i`` was high in cycle *v*,
* a swap that changed the mode took effect at the end of cycle *v* (see below),
* reset was asserted during cycle *v* or before it.

Output stream
-------------

The result for the pair of cycle *t* is on ``lanes_o`` in cycle *t*\ +5
(``PEQ_LATENCY``). The fields of ``lanes_o`` in cycle *t*\ +5 are:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``valid``
     - 1 when ``flush_i`` was low in every cycle from *t* to *t*\ +4, and reset
       was not asserted in that span
   * - ``defect``
     - ``defect_i`` of cycle *t* when ``valid`` is 1, else 0
   * - ``mode``
     - the active mode of cycle *t*, whether valid or not
   * - ``sample[0]``
     - ``y`` of ``A0(t)`` when ``valid`` is 1, else 0
   * - ``sample[1]``
     - ``y`` of ``A1(t)`` when ``valid`` is 1 and ``mode`` is 4x, else 0

Note that ``flush_i`` also removes the results still in the pipeline, so a
one-cycle pulse on ``flush_i`` in cycle *f* gives five cycles with ``valid``
low (*f*\ +1 to *f*\ +5) and the first valid result in cycle *f*\ +6, taken from
the pair of cycle *f*\ +1 with an all-zero history.

Pipeline
--------

The five stages run the same in both modes. Each stage ends in a register and
no stage contains more than one carry chain.

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - register contents
   * - 1
     - window selection from ``adc_i`` and the history, coefficient selection
       from the active bank, Booth recoding and partial-product selection
     - 4 partial products of 11 bits and 4 negate bits per generator, for 34
       generators, and the history
   * - 2
     - first six 3:2 carry-save levels of each tree (86 rows to 8)
     - 8 rows of 23 bits per tree
   * - 3
     - rest of each tree, 8 rows to 2 in four levels for lane 1 and 16 rows
       to 2 in six levels for lane 0, whose upper 8 rows are the lane 1 rows
       at 8x and zero at 4x
     - 2 rows of 23 bits per lane
   * - 4
     - carry-propagate adder
     - 23-bit accumulator per lane
   * - 5
     - shift, saturation and valid gating
     - ``lanes_o``

The merge at 8x is placed after the first half of the trees, where it costs
two levels in stage 3 and no extra stage. Generators 0 to 16 feed the tree of
lane 1 and always form ``c[g] * x[2t+1-g]``.
Generators 17 to 33 feed the tree of lane 0. At 4x generator 17 + *g* forms
``c[g] * x[2t-g]``. At 8x it forms ``c[17+g] * x[2t-16-g]`` for *g* = 0 to 15
and zero for *g* = 16.

Booth recoding uses the sample as multiplier. Digit *j* (0 to 3) of sample
*x* is ``-2 x[2j+1] + x[2j] + x[2j-1]`` with ``x[-1] = 0``, where the brackets
select bits. A partial product holds 0, *c* or *2c* as an 11-bit value, inverted
when the digit is negative, and its negate bit adds the missing one at its least
significant position. Every tree has 68 partial-product rows, 17 rows of
negate bits and one constant row. The constant row holds the rounding constant
128. At 8x the constant row of the lane 1 tree is zero, so the merged sum
contains the constant once. The 23-bit accumulator cannot overflow because
``|A + 128| < 2^22`` for every coefficient and sample value.

The reference model does not need the internal rows. Only the arithmetic in
Filter is observable.

Coefficient banks
-----------------

There are two physical banks of 33 coefficients. The bank pointer (``status_o.bank``)
names the active bank, and the other bank is the shadow bank.
``shadow_coef_o`` and ``active_coef_o`` show them in index order.

A write (``coef_write_i.write`` high in cycle *t*) stores ``coef_write_i.value``
at ``coef_write_i.index`` of the shadow bank at the end of cycle *t*. It is
ignored when the index is 33 or more, or when ``status_o.swap_pending`` is high
in cycle *t*.

A swap exchanges the roles of the banks by toggling the pointer, so the former
active bank becomes the shadow bank with its contents unchanged. Because the
active bank is read only in stage 1, the whole pipeline slot of cycle *t* uses
the bank that is active in cycle *t*. No output mixes banks.

Swap timing
-----------

A swap request is ``swap_i.request`` high in a cycle *r* in which
``status_o.swap_pending`` is low. It is accepted, and the delay *D* is set:

* *D* = ``cfg_i.afe_latency`` of cycle *r* when ``swap_i.cutoff`` differs from
  ``cutoff_code_o`` in cycle *r*,
* *D* = 0 otherwise.

The cutoff code register takes ``swap_i.cutoff`` at the end of cycle *r*, so a
new code is on ``cutoff_code_o`` from cycle *r*\ +1. The swap takes effect at
the end of cycle *r*\ +\ *D*, and the first pair equalized with the new bank is
that of cycle *s* = *r*\ +1+\ *D*. ``afe_latency`` is therefore the number of
cycles from the first cycle with the new code on ``cutoff_code_o`` to the first
``adc_i`` pair that is equalized with the new coefficients.
``status_o.swap_pending`` is high in cycles *r*\ +1 to *r*\ +\ *D* (never when
*D* = 0).

At the end of cycle *s*\ -1 the following happen together:

* the bank pointer toggles,
* the active mode takes the value of ``mode_req_i`` in cycle *s*\ -1,
* when the active mode changes, the history is cleared.

``settle_o`` is high in cycles *s*\ +5 to *s*\ +4+\ ``settle_span``, where
``settle_span`` is the value of ``cfg_i.settle_span`` in cycle *s*\ +4. It
starts with the first result of the new bank on ``lanes_o``. A
``settle_span`` of 0 gives no settling hold. Every swap starts a settling span,
with or without a cutoff change, because new coefficients disturb the loops as
much as a new cutoff does. When swaps follow each other closely, ``settle_o``
in cycle *u* is decided by the latest swap with *s*\ +5 <= *u* alone, so a new
swap restarts the span from its own *s* and may also shorten it.

When the mode changed at the swap, ``mode_flush_o`` is high in cycle *s*\ +5,
together with the first result of the new mode on ``lanes_o``
(``lanes_o.mode`` already shows the new mode). Results of the old mode that
were in the pipeline before *s* leave normally, with ``valid`` set and the old
``lanes_o.mode``. The first new-mode window has an all-zero history.

A change of ``mode_req_i`` without a swap has no effect. The swap and its
settling hold do not depend on ``flush_i``, and ``settle_o`` and
``mode_flush_o`` are set as above whether or not the results are valid.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - coefficient write while ``swap_pending`` is high
     - ignored, both banks unchanged
   * - coefficient write in the cycle of an accepted request
     - stored in the shadow bank, so it is part of the bank being activated
   * - swap request while ``swap_pending`` is high
     - ignored, including its cutoff code, and the pending swap keeps its timing
   * - swap request in the cycle after a swap with *D* = 0
     - accepted as a new swap
   * - ``flush_i`` while a swap is pending
     - the swap, cutoff code and settling hold proceed unchanged, only the
       datapath is cleared
   * - ``mode_req_i`` changing while a swap is pending
     - the value in cycle *s*\ -1 is taken
   * - ``cfg_i`` changing while a swap is pending or settling
     - no effect on that swap, the values are taken at the cycles named above

The register bank answers PSLVERR to a shadow write or a swap request while
``swap_pending`` is set, so the first and third cases do not arise from APB
under normal operation.

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``status_o.bank``
     - bank pointer
   * - ``status_o.mode``
     - active mode (the mode applied in stage 1 in the current cycle)
   * - ``status_o.swap_pending``
     - as in Swap timing
   * - ``status_o.cutoff``
     - same as ``cutoff_code_o``

Reset
-----

.. list-table::
   :header-rows: 1

   * - state
     - reset value
   * - both banks
     - ``c[0]`` = 256, every other coefficient 0 (pass-through)
   * - bank pointer
     - 0
   * - active mode
     - 4x
   * - ``cutoff_code_o``
     - 8 (``CUTOFF_CODE_RESET``)
   * - ``swap_pending``, settling span, ``mode_flush_o``
     - 0
   * - history
     - all zero
   * - ``lanes_o``
     - all zero (``valid`` low for the first five cycles after reset)

A reset drops a pending swap, the settling span and any ``mode_flush_o``
pulse still on its way, and the banks return to the pass-through values.

Register defaults
-----------------

The unit needs these reset values in the register bank:

.. list-table::
   :header-rows: 1

   * - register field
     - default
     - reason
   * - ``CTRL.mode``
     - 0 (4x)
     - matches the reset mode, so the first swap does not flush
   * - ``PEQ_CFG.afe_latency``
     - 24
     - 12 bits at 4x, inside the AFE delay range of 10 to 15 bits
   * - ``PEQ_CFG.settle_span``
     - 128
     - 64 bits at 4x
   * - ``PEQ_SWAP.cutoff``
     - 8
     - same as ``CUTOFF_CODE_RESET``, so a swap without a new code does not
       wait for the AFE
