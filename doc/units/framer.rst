Sync and framing (nrc_framer)
=============================

The framer takes one detected bit per strobe from the soft-output unit, finds
the programmable sync mark, keeps a frame grid with a detection window and a
flywheel, and packs the bits into 128-bit beats for the output buffer. Bits
arrive with gaps or at up to one per cycle. All processing below is defined
per received bit (a step), so gaps between bits never change the output.

A frame is the sync period. Its first bit is the first bit of the sync mark,
so the mark is the head of the frame and is delivered with it. Every frame
starts a new beat and has exactly ``frame_beats`` beats, with the one
exception of a truncated frame described below.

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
     - closes the open frame and returns to search
   * - ``search_en_i``
     - in
     - logic
     - allows a match to open a search span (see Frame grid and window)
   * - ``cfg_i``
     - in
     - ``frame_cfg_t``
     - settings from FRAME_CTRL, FRAME_LEN, SYNC_PATTERN and SYNC_MASK
   * - ``bit_i``
     - in
     - ``soft_bit_t``
     - detected bit, LLR, erasure and defect flags, qualified by ``valid``
   * - ``beat_o``
     - out
     - ``beat_t``
     - packed beat, qualified by ``valid``, at most one every 8 cycles
   * - ``status_o``
     - out
     - ``frame_status_t``
     - sync state and one-cycle event pulses

Settings
--------

Settings are read at every step. They must only be changed while the framer
is disabled (``enable`` low) or while ``flush_i`` is asserted, because a change
in mid-frame has no defined effect on the grid.

.. list-table::
   :header-rows: 1

   * - field
     - register
     - effective value
     - reset default
   * - ``enable``
     - FRAME_CTRL[0]
     - low acts as a continuous flush
     - 1
   * - ``sync_pattern``
     - SYNC_PATTERN
     - low ``L`` bits, bit ``L-1`` first in time
     - 0xFF1C7C3C
   * - ``sync_mask``
     - SYNC_MASK
     - bit ``i`` set compares pattern bit ``i``
     - 0xFFFFFFFF
   * - ``sync_len``
     - FRAME_CTRL[13:8]
     - ``L = min(sync_len, 32)``, 0 disables detection
     - 32
   * - ``err_tol``
     - FRAME_CTRL[19:16]
     - ``E``, largest accepted number of mismatches
     - 3
   * - ``window``
     - FRAME_CTRL[22:20]
     - ``W``, 0 to 7 bits either side
     - 4
   * - ``loss_limit``
     - FRAME_CTRL[27:24]
     - ``K = max(loss_limit, 1)`` counted misses
     - 4
   * - ``frame_beats``
     - FRAME_LEN[7:0]
     - clamped to 32 to 128, frame length ``N = 16 * frame_beats`` bits
     - 64

Structure
---------

``nrc_framer`` holds the settings registers and three stages, each in a module
of its own. ``nrc_framer_search`` keeps the history, counts the mismatches and
carries every bit and every clear through the detection pipeline.
``nrc_framer_grid`` keeps the grid position, the sync state, the miss count
and the best candidate, decides where frames start and drives ``status_o``.
``nrc_framer_packer`` contains the delay line, the beat packer and the output
queue, and drives ``beat_o``. The grid and the packer change state only in a
step or in the cycle in which a clear takes effect, which the search stage
signals, so all three stay aligned with the bit in the last pipeline stage.

The signals between the stages are listed below. All are combinational
outputs of the driving stage, valid in the cycle of the step.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - to
     - meaning
   * - ``clear_step``
     - search
     - grid, packer
     - a clear takes effect in this cycle in place of a step
   * - ``step``
     - search
     - grid, packer
     - the bit in the last pipeline stage is processed
   * - ``line_bit`` (``line_bit_t``)
     - search
     - packer
     - bit, LLR and erasure flag of the step, entering the delay line
   * - ``defect``
     - search
     - grid
     - defect flag of the step
   * - ``match``
     - search
     - grid
     - the step is a match as defined below
   * - ``mismatches``
     - search
     - grid
     - ``M`` of the step
   * - ``mark_valid``
     - grid
     - packer
     - a frame start is placed in this step
   * - ``mark_index``
     - grid
     - packer
     - position of the start in the delay line, in steps before the current bit (0 is the current bit)
   * - ``mark_tag`` (``frame_tag_t``)
     - grid
     - packer
     - start, slip and unsynchronized flags of the new frame
   * - ``mark_clear_newer``
     - grid
     - packer
     - also removes every start at a position below ``mark_index`` (realignment)

The settings registers are loaded from ``cfg_i`` in every cycle and feed the
stages directly. The search stage takes ``L``, the pattern, the mask limited to
``L`` bits and ``E``. The grid takes ``L``, ``K``, ``N``, the window bounds
``N - W`` and ``N + W``, the mark offsets ``L - 1`` and ``L - 1 + W``, the
defect span ``2W + L`` and the search span ``2W``. The packer takes
``frame_beats``.

Sync detection
--------------

A history register holds the hard bits of the last 32 steps, ``h[j]`` being
the bit received ``j`` steps ago (``h[0]`` is the current bit). Both the
history and a count of bits received since the last clear are zeroed by reset
and by a clear (``flush_i`` or ``enable`` low). At every step the number of
mismatches is::

    M = popcount((h ^ sync_pattern) & sync_mask & (2**L - 1))

The step is a match when ``L > 0``, at least ``L`` bits have been received
since the last clear (the current bit included), and ``M <= E``. The current
bit is then the last bit of the mark, and the frame that the mark heads starts
``L - 1`` bits earlier. Matches are evaluated at every step, including during
a defect.

Frame grid and window
---------------------

The grid is kept as a position ``p`` counted in steps from a reference bit.
The reference bit is the last bit of the latest accepted mark, or its
flywheel replacement. ``p`` is 0 at the reference bit and counts up by one per
step. A mark centred on the grid matches at ``p = N``.

In the locked and flywheel states the window is the set of steps with
``N - W <= p <= N + W``, and a match in it is a candidate with offset
``d = p - N``. Matches outside the window are ignored. The decision is taken
at the step with ``p = N + W``, when every candidate has been seen. The best
candidate is accepted. It is the one with the smallest ``M``, and among equal
``M`` the one with the smallest ``|d|``, and among those the earlier one
(``d < 0``). Equivalently, candidates are ranked by the key ``(M, r)`` with
``r = 2d`` for ``d >= 0`` and ``r = -2d - 1`` for ``d < 0``, and the smallest
key wins. The first match is not taken at once because a mark shifted by one
bit differs from the pattern in only a few bits (its transitions), so with a
detector error near a transition the shifted position can pass ``E`` ahead of
the true one.

The accepted step becomes the new reference, so at the deciding step ``p``
is set to ``W - d``. The accepted frame starts at the bit ``L - 1`` steps
before the accepted step, which is ``N + d`` bits after the start of the
previous frame.

If there is no candidate by the step with ``p = N + W``, the sync is missed.
The flywheel places the next frame start exactly ``N`` bits after the
previous one and moves the reference to the step where ``p`` was ``N``, so
``p`` becomes ``W`` at the missing step and counts on from there.

In ``SYNC_SEARCH`` and ``SYNC_LOST`` there is no expected position. The first
match that finds the search enabled opens a search span of ``2W + 1`` steps,
that match included, and the decision is taken at the last step of the span. Every match in the span is a
candidate, ranked by ``M`` alone with ties to the earlier step, and the best
one is accepted as above. The span has the length of the window, so the
decision is never later than in the locked states and the same delay line
covers it. A true mark more than ``2W`` steps after the first match is not
considered. With ``W = 0`` the first match is accepted at once.

The search is enabled in a step when ``search_en_i`` was high in the cycle
before it (the input is registered with the settings). A match that finds it
disabled is ignored, while a span that is already open runs to its end. The
beam drives ``search_en_i`` high while its timing loop has phase lock
(``TRACK``) or is disabled (``TIM_CTRL.timing_en`` low). During pull-in the
strobes run at the wrong rate and bits are lost or repeated, so a mark found
then would place the grid on bits that slip away before the next mark. Such a
grid is off by the number of slipped bits, which is far outside the window,
and the flywheel would keep it until ``K`` misses. The grid states do not
depend on ``search_en_i``.

A miss is excused when a bit with ``defect`` set was received in the last
``2W + L`` steps up to and including the missing step. These steps cover every
bit of every candidate mark of the window, so a dropout that starts inside a
sync mark also excuses the miss.

State machine
-------------

The state is reported in ``status_o.state`` with the ``sync_state_e``
encoding. A clear and reset both enter ``SYNC_SEARCH``.

.. list-table::
   :header-rows: 1

   * - state
     - event
     - next state and action
   * - ``SYNC_SEARCH``
     - end of a search span
     - ``SYNC_LOCKED``, first frame starts, ``sync_found``
   * - ``SYNC_LOCKED`` or ``SYNC_FLYWHEEL``
     - ``p = N + W`` with a candidate
     - ``SYNC_LOCKED``, miss count cleared, ``sync_found``, and ``slip`` when ``d`` is not 0
   * - ``SYNC_LOCKED`` or ``SYNC_FLYWHEEL``
     - miss, excused
     - ``SYNC_FLYWHEEL``, flywheel frame starts, ``sync_missed``
   * - ``SYNC_LOCKED`` or ``SYNC_FLYWHEEL``
     - miss, counted, miss count + 1 below ``K``
     - ``SYNC_FLYWHEEL``, miss count + 1, flywheel frame starts, ``sync_missed``
   * - ``SYNC_LOCKED`` or ``SYNC_FLYWHEEL``
     - miss, counted, miss count + 1 reaches ``K``
     - ``SYNC_LOST``, flywheel frame starts, ``sync_missed`` and ``sync_lost``
   * - ``SYNC_LOST``
     - ``p = N``, not at the end of a search span
     - stays, flywheel frame starts, ``p`` becomes 0
   * - ``SYNC_LOST``
     - end of a search span
     - ``SYNC_LOCKED``, realignment frame starts, miss count cleared, ``sync_found`` and ``realign``

The miss count is the number of counted misses since the last accepted match.
An excused miss neither increments nor clears it. In ``SYNC_LOST`` there is
no window, the flywheel keeps the grid at ``N`` bits, and a search span
opened at any position (including ``p = N``) realigns.

Delay line
----------

Every bit passes a delay line of exactly 47 bits (the framer delay reported in
BUILD[23:16]) between the sync detector and the beat packer. Bit ``k`` enters
the packer at the step of bit ``k + 47``. The line is long enough for the
latest decision to be made before it is needed. An accepted mark is decided
up to ``2W`` steps after its last bit, so up to ``L - 1 + 2W <= 45`` steps
after its first bit, and a flywheel start ``W + L - 1 <= 38`` steps after.
The packer also needs to know whether the bit after the one it packs is a
frame start, which takes two more bits. Frame starts are therefore marked on
bits that are still in the line, and the packer never waits.

A clear discards the bits in the line and in the detection pipeline.

Beat packing
------------

The packer keeps an open frame, the number of beats already sent for it, and a
beat being filled. It processes the bit leaving the line as follows.

1. If the bit is marked as a frame start and a frame is open with a partly
   filled beat, the remaining positions of that beat are filled with erased
   bits and the beat is sent as the last of its frame. The bit then opens a new
   frame in position 0 of a new beat.
2. Otherwise, if a frame is open, the bit takes the next position. A beat with
   all 16 positions filled is sent. It is the last beat of its frame if it is
   beat ``frame_beats`` of the frame or if the next bit in the line is marked
   as a frame start.
3. Otherwise the bit is discarded. In ``SYNC_SEARCH`` these are bits before
   the first sync. In the other states they are the surplus bits of a late
   slip.

An erased (fill) position has bit 0, LLR 0 and erasure 1. A frame is closed
when its last beat is sent, and bits that follow it before the next frame
start are discarded.

Slips
-----

A match accepted with ``d < 0`` is an early slip. The previous frame has
received ``N + d`` bits, which always lie in its last beat because ``W`` is
below 16, so step 1 fills ``-d`` positions with erased bits and the frame keeps
its length. A match with ``d > 0`` is a late slip. The previous frame is
complete after ``N`` bits and the ``d`` bits before the new frame start are
discarded and reported in ``dropped_bits``. Either way the new frame carries
the slip flag.

Realignment after loss
----------------------

In ``SYNC_LOST`` the open frame is a flywheel frame and the realigning mark can
fall anywhere in it. The realignment frame starts at its mark. A flywheel
start placed during the search span on a bit after the mark's first bit is
removed, because it belongs to the old grid and would cut the new frame. The
open frame is then ended by step 1 at the beat being filled, or, when the mark falls on a
beat boundary, at the beat just completed. It carries ``tlast`` and, if it has
fewer than ``frame_beats`` beats, the truncated flag. Truncation is the only
case where a frame is shorter than ``N`` bits. The framer never writes more
than one fill beat for it, so the bits of the new frame are not held back and
the new frame is delivered intact. A flywheel frame that has only just started
when the mark is found is cut to a single truncated beat.

Beat format and flags
---------------------

Position ``i`` of a beat (0 first in time) is placed in ``data[i]`` (bit),
``data[16 + 6*i +: 6]`` (LLR) and ``data[112 + i]`` (erasure). The LLR and
erasure flag are passed unchanged from ``bit_i``.

.. list-table::
   :header-rows: 1

   * - field
     - set on
     - meaning
   * - ``user[0]`` frame start
     - first beat of a frame
     - the beat begins with the frame's first bit
   * - ``user[1]`` slip
     - every beat of the frame
     - the frame starts at a mark accepted with ``d`` not 0, or at a realignment
   * - ``user[2]`` unsynchronized
     - every beat of the frame
     - the frame start was placed by the flywheel at the miss that lost sync or in ``SYNC_LOST``
   * - ``user[3]`` truncated
     - last beat of the frame
     - the frame has fewer than ``frame_beats`` beats (realignment or clear)
   * - ``user[4]`` overflow
     - never
     - set only by the output buffer
   * - ``last``
     - last beat of the frame
     - end of the frame

Flywheel frames placed before the loss (in ``SYNC_FLYWHEEL``, or at a miss
that does not reach ``K``) carry no unsynchronized flag. The first frame after
``SYNC_SEARCH`` carries neither slip nor unsynchronized. In ``SYNC_SEARCH``
nothing is sent. The output buffer can also set ``user[3]``, on the last beat
it kept of a frame cut by an overflow.

Beat spacing
------------

Full beats are at least 16 cycles apart because a bit takes at least one
cycle, but a fill or truncated beat can be completed in the cycle after a
full one. Sent beats go through a two-entry queue that releases at most one
beat every 8 cycles, and ``beat_o`` is driven from a register. This is the
rate that the output buffer is specified for. The queue cannot overflow. A
full beat lets it gain 8 cycles, short beats only come from the end of a slip
frame (at least 9 bits), a truncation and a clear, and at most two of them
are ever waiting. The queue is not emptied by a clear.

Flush and disable
-----------------

``flush_i``, and ``enable`` low, clear the framer. The bit on ``bit_i`` in a
clear cycle is ignored. The clear travels through the detection pipeline with
the bits, so every bit received before it is processed first. It then takes
effect in place of a step: the bits in the delay line are discarded, and if a
frame is open it is closed at once: a
partly filled beat has its remaining positions erased, and if no position is
filled a fully erased beat is sent. The beat carries ``last`` and, if the frame
then has fewer than ``frame_beats`` beats, the truncated flag. The state
becomes ``SYNC_SEARCH`` and the miss count 0. Settings and the output queue
are kept.

Status
------

``status_o`` is driven from a register. Event fields are pulses of one cycle,
one cycle after the step that causes them, and ``state`` changes in the same
cycle. An accepted mark causes its events at the deciding step, which is the
step with ``p = N + W`` or the last step of a search span, not the step of the
mark.

.. list-table::
   :header-rows: 1

   * - field
     - pulse
   * - ``sync_found``
     - every accepted mark (first sync, in window, realignment)
   * - ``sync_missed``
     - every miss in ``SYNC_LOCKED`` or ``SYNC_FLYWHEEL``, excused or not
   * - ``sync_lost``
     - entry to ``SYNC_LOST``
   * - ``realign``
     - a mark accepted in ``SYNC_LOST``
   * - ``slip``
     - a mark accepted in the window with ``d`` not 0
   * - ``window_mark``
     - a mark accepted in the window with ``d`` = 0 (with ``sync_found``)
   * - ``miss_counted``
     - a miss that is not excused (with ``sync_missed``)
   * - ``dropped_bits``
     - ``d`` (1 to 7) at a late slip, 0 otherwise

``window_mark`` is never set for the first mark after ``SYNC_SEARCH`` or for
a realignment, and ``miss_counted`` is never set for an excused miss. The head
frequency unit of ``nrc_rdc4`` counts confirmations on these two pulses.

Latency
-------

The detection pipeline takes 4 cycles from ``bit_i`` to the step. The
history is updated in the first, the mismatches of each 8-bit group are
counted in the second, the group counts are added in pairs in the third, and
``M`` is formed in the fourth. A beat is
sent at the step of the bit that completes it (the step of its last bit plus
47 bits, or the step of the next frame start for a fill beat) and, when the
queue does not hold it back, appears on ``beat_o`` 2 cycles after that step,
which is 6 cycles after that bit was on ``bit_i``. A clear takes effect 4 cycles
after the ``flush_i`` cycle, and its closing beat appears 2 cycles after that
when not held back.

Assertions
----------

The RTL checks that ``beat_o`` beats are at least 8 cycles apart, that the
output queue never overflows, that every frame sent without the truncated flag
has exactly ``frame_beats`` beats, that a beat following a last beat is a
frame start, that a fill never spans more than the current beat, and that
every frame start is marked at most 45 bits back in the delay line. A
realignment mark is checked to sit on the accepted start, which is what lets
one ``mark_index`` serve both the new start and the removal of newer ones.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - case
     - check
   * - early and late slips at ``d = -W`` and ``d = +W`` with ``W = 7`` and ``L = 32``
     - frame length, fill positions, ``dropped_bits``, slip flags
   * - two candidates in the window, the earlier with more mismatches
     - the later one is accepted
   * - candidates at ``d = -1``, 0 and +1 with equal ``M``, then at ``d = -1`` and +1 only
     - ``d = 0`` is accepted, then ``d = -1``
   * - a match with errors opening a search span and the clean mark later in the span
     - the first frame starts at the clean mark
   * - a mark at bit 40 of a +2 % channel, before phase lock, and 2,048-bit frames
     - the first frame starts at the next mark, and the later frames stay on its grid
   * - sync loss after ``K`` counted misses, then a mark found 160 bits into a flywheel frame at 2,048-bit frames
     - flywheel frames flagged unsynchronized, the open frame truncated at its current beat, the new frame complete, beat spacing of at least 8 cycles
   * - 5,000-bit defect at 512-bit frames
     - no loss, a continuous frame count, no unsynchronized flag
   * - defect starting inside a sync mark
     - the miss is excused
   * - flush in mid-beat and on a beat boundary
     - closing beat, truncated flag, return to search
