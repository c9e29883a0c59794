Head frequency (nrc_head_freq)
==============================

The beams of one head read one medium at one speed, so their channel bit rates
differ by a small spread only. ``nrc_rdc4`` uses that fact to keep the
frequency of every beam's timing loop right under crosstalk, where a single
beam's run-length pull-in can end up to 1.8 % off and a loop that enters
``TRACK`` a few tenths of a percent off slips while its integrator pulls in.
A small unit in the shared part of the core keeps a head frequency H, pulls
the beams in together while there is none, and keeps every aided beam's
integrator within a window around it. ``nrc_rdc1`` has no head frequency
unit, and its timing loop sees aiding off.

The design accepts beams whose bit rates differ by up to 0.2 %. The window
must be wider than that spread plus the integrator's noise, and its reset
value is about 0.4 %.

Frequencies in this document are integrator words of the timing loop
(``ACC_W`` = 32 bits, two's complement, in units of 2^-12 NCO LSB, so that
the top 20 bits are the NCO frequency word of ``BEAM_FREQ``). A bit-rate
offset of +1 % is a frequency word of about -83,886 NCO LSB.

Ports
-----

All ports are in the core clock domain. The unit is instantiated in
``nrc_rdc_core`` when ``NUM_BEAMS`` is 2 to 4, and its sums of beam
results cover that range.

.. list-table::
   :header-rows: 1
   :widths: 18 8 26 48

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - core clock, asynchronous reset, active low
   * - ``cfg_i``
     - in
     - ``hf_cfg_t``
     - ``HF_CTRL`` and ``HF_PULL`` fields
   * - ``frame_beats_i``
     - in
     - logic [7:0]
     - ``FRAME_LEN.frame_beats``, limited to 32 to 128 as in the framer
   * - ``beam_i``
     - in
     - ``hf_beam_t [NUM_BEAMS]``
     - state of each timing loop (below)
   * - ``frame_i``
     - in
     - ``hf_frame_t [NUM_BEAMS]``
     - framing events of each beam (below)
   * - ``aid_o``
     - out
     - ``hf_aid_t [NUM_BEAMS]``
     - orders and values for each timing loop, from registers (below)
   * - ``status_o``
     - out
     - ``hf_status_t``
     - ``HF_STATUS``, ``HF_FREQ`` and ``HF_SHARED``, from registers

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - field
     - meaning
   * - ``beam_i.pull_in``
     - the loop is in ``PULL_IN``, not held and not cleared
   * - ``beam_i.held``
     - the loop is in a hold (defect, its tail or a settling span)
   * - ``beam_i.at_edge``
     - the last integrator update was limited by the window
   * - ``beam_i.state``
     - loop state
   * - ``beam_i.result``, ``result_good``, ``step``
     - a window result of the run-length frequency detector in ``PULL_IN``.
       The unit does not use them
   * - ``beam_i.phasor``, ``phasor_re``, ``phasor_im``
     - a one-cycle pulse with the product sum of a member window (see
       Phasor pull-in), 33 bits signed each
   * - ``beam_i.acc``
     - integrator word
   * - ``frame_i.active``
     - the beam is enabled and not flushed: neither the beam flush (the beam
       enable of the cycle before, inverted) nor the mode flush is set
   * - ``frame_i.strobe``
     - an NCO strobe of the beam
   * - ``frame_i.mark``
     - ``frame_status.window_mark`` of the framer
   * - ``frame_i.lost``
     - ``miss_counted``, ``slip``, ``realign`` or ``sync_lost`` of the framer
   * - ``aid_o.aid``
     - the beam is aided: H valid and the beam not running alone, as
       ``status_o`` shows them in the cycle before. A write of ``aid_en`` = 0
       drops H, so ``aid`` falls with ``valid``. The loop loads and limits
       its integrator only with ``aid`` and ``valid`` both set
   * - ``aid_o.valid``
     - H is valid
   * - ``aid_o.member``
     - the beam is in the shared pull-in set, and its integrator follows
       ``shared`` while it is in ``PULL_IN`` and not held
   * - ``aid_o.pull``
     - ``aid_en`` set, H invalid and the beam not running alone, as
       ``status_o`` shows them in the cycle before. The phasor sums of the
       beam run while it is set
   * - ``aid_o.start``
     - a shot starts, and the beam empties its phasor sums
   * - ``aid_o.block``, ``window``
     - b (2 to 7) and w (0 to 12) of the current shot
   * - ``aid_o.restart``
     - a one-cycle order to return to ``PULL_IN``. A loop in a hold keeps it
       until the hold ends
   * - ``aid_o.freq``
     - H
   * - ``aid_o.low``, ``high``
     - H - W and H + W, limited to the integrator range
   * - ``aid_o.shared``
     - S

Registers
---------

The fields sit in the global window and are listed in the specification
(``HF_CTRL``, ``HF_PULL``, ``HF_STATUS``, ``HF_FREQ``, ``HF_SHARED`` and
``TIM_SETTLE``).
Their meaning is:

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - field
     - reset
     - meaning
   * - ``HF_CTRL.aid_en``
     - 0
     - aiding on; 0 keeps H invalid and every beam on its own loop
   * - ``HF_CTRL.step_shift``
     - 12
     - k, the step of H toward a confirmed beam, (acc - H) x 2^-k
   * - ``HF_CTRL.confirm_frames``
     - 2
     - marks in a row that confirm a beam in ``TRACK`` (0 acts as 1)
   * - ``HF_CTRL.window``
     - 131
     - half-width W of the clamp window, in units of 2^20 (256 NCO LSB)
   * - ``HF_CTRL.aided_limit``
     - 16
     - frames that a beam may stay aided without being confirmed (0 for no
       limit). A frame is the framer's frame, ``FRAME_LEN.frame_beats``
       clamped to 32 to 128, times 16 strobes of the beam. A limit that does
       not cover the frames up to the first sync plus ``confirm_frames``
       marks is not allowed, because H is then dropped before any beam is
       confirmed, over and over.
   * - ``HF_PULL.block0``, ``block1``, ``block2``
     - 3, 5, 6
     - b of shots 0, 1 and 2, blocks of 2^b strobes (values below 2 act as
       2)
   * - ``HF_PULL.shots``
     - 3
     - shots before H becomes provisional (0 acts as 1)
   * - ``HF_PULL.shot_results``
     - 1
     - window results of each member summed in one shot (0 acts as 1)
   * - ``HF_PULL.win_shift``
     - 7
     - w, member windows of 2^w strobes (values above 12 act as 12)
   * - ``HF_STATUS.shot``
     - 0
     - the current shot, 0 while the shared set is empty
   * - ``TIM_SETTLE.settle_en``
     - 0
     - 1 lets a beam enter ``TRACK`` only on a settled integrator
   * - ``TIM_SETTLE.settle_shift``
     - 6
     - n, the settle test's block of 2^n phase updates (values below 2 act
       as 2)
   * - ``TIM_SETTLE.settle_thr``
     - 32
     - largest change of the integrator over one block, in units of 2^20
       (256 NCO LSB)

``TIM_SETTLE`` belongs to the timing loop of both builds. With its reset
value the settle test passes at once, and with ``HF_CTRL.aid_en`` clear no
beam is aided, so every first-release behaviour is kept cycle for cycle.

Operation
---------

H is invalid, provisional or confirmed. It is invalid after reset and while
``aid_en`` is clear.

*Shared pull-in.* While H is invalid, every beam that is in ``PULL_IN``, not
held, not flushed or disabled, and not running alone (see below) is a member
of the shared set, and n is the number of members in a cycle. A member's
integrator follows one shared integrator S instead of its own window results.
S is moved in shots by the phasor sums of the members (see Phasor pull-in).
A move beyond the pull-in range leaves S at the edge of the range, so the
next shot, with its longer blocks, starts on the side of the offset. A beam
in a hold leaves the set with its integrator frozen and is not counted, and
it rejoins when the hold ends. S keeps its value while
the set is empty only because its beams are held in ``PULL_IN`` (a scratch
across every track), so they rejoin at the estimate they left. Otherwise S is
zero while the set is empty and H is invalid.

*Provisional H.* The move of S at the end of the last shot makes H valid and
provisional with the moved value of S. The lock test of the run-length
detector plays no part.

*Aiding.* While H is valid and ``aid_en`` is set, every beam that is not
running alone is aided:

- A beam in ``PULL_IN`` that is not held loads its integrator with H and
  moves to ``ACQUIRE``. This covers the members when H first becomes valid,
  and a beam that starts an acquisition later (after an enable, a flush or a
  return ordered by this unit).
- A beam that leaves ``TRACK`` for ``ACQUIRE`` loads its integrator with H.
- Every integrator update in ``ACQUIRE`` and ``TRACK`` is limited to the
  window [H - W, H + W]. An update that the window limits puts the beam at
  its edge until the next update that it does not limit.
- A beam at its edge fails the lock test of every update. It leaves
  ``TRACK`` at its next update and cannot enter ``TRACK`` while the window
  holds it, so its phase lock stays low and its reacquisition span stays
  open.
- Nothing is loaded or limited during a hold. A beam that resumes from a
  hold in ``ACQUIRE`` or ``TRACK`` keeps its coast frequency and is never
  loaded from H, and the window applies again from its next update.

A load, an exit from ``PULL_IN`` and a limited update that moves the
integrator each restart the slow frequency average that the loop coasts on,
so that the next hold never coasts on a frequency from before the change. A
limited update that leaves the integrator where it was (already at the bound)
restarts nothing. The cycle rules of the load, the window, membership and the
return are given in the timing loop document (*NCO, interpolator and timing
loop*, section Head frequency aiding).

*Settled entry to TRACK.* In ``ACQUIRE`` the loop counts its phase updates
in blocks of 2^n. At the end of a block the integrator is settled when it
moved by no more than ``settle_thr`` over the block. With ``settle_en`` set,
``TRACK`` is entered only when the lock counter's entry condition holds and
the last block was settled. The counter then waits at its entry ceiling
less one. Entry to ``ACQUIRE`` (a load included) and a limited update that
moves the integrator clear the settled flag and restart the block.

*Confirmation.* A beam is confirmed while it is in ``TRACK`` and its framer
has accepted a mark inside the search window with no slip for
``confirm_frames`` frames in a row. The first mark after a search and a
realignment do not count. A miss whose window overlaps a defect span
neither counts nor ends the run. A counted miss, a slip, a realignment, a
sync loss, an exit from ``TRACK``, a disable or a flush ends it. The run
count saturates at 15, and runs are counted only while ``aid_en`` is set.

*Confirmed H.* The first confirmation makes H confirmed. If H was invalid,
it takes that beam's integrator (the lower-numbered beam's when two are
confirmed in one cycle). A provisional H keeps its value. While H is
confirmed it steps toward each confirmed beam's integrator in turn,
H += (acc - H) >>> k, with an arithmetic shift that rounds toward minus
infinity, so H never passes the integrator. The beams are visited in index
order, those that are not confirmed are skipped, and the first visit after H
becomes confirmed goes to the lowest confirmed beam.

*Drop.* H is dropped when

- the last confirmed beam stops being confirmed,
- a confirmed beam stops being confirmed while at its window edge,
- H is provisional and an aided beam has been aided for ``aided_limit``
  frames without being confirmed, or
- ``aid_en`` is written 0.

On a drop H becomes invalid and reads 0, S starts from zero, every
confirmation run ends and no beam runs alone. A beam stays where it is only
when it was confirmed before the events of the cycle of the drop, is still
confirmed after them and is not at its window edge. A write of ``aid_en`` = 0
ends no confirmation for this test. Every other enabled beam is ordered back
to ``PULL_IN``, from ``TRACK`` as well, so its phase lock falls and its
reacquisition span opens. This includes the beam whose loss causes the drop,
because after a common speed step it can sit off frequency in ``TRACK``
without being at its edge in that cycle. The beams that stay remain in
``TRACK`` on their own loops and confirm H again after ``confirm_frames``
further marks. A beam that is in a hold when it is ordered back returns
when its hold ends.

*Running alone.* A beam that has been aided for ``aided_limit`` frames
without being confirmed while H is confirmed returns to ``PULL_IN`` alone.
It is then neither aided nor a member, so a wrong H cannot hold it. It
stops running alone when it is confirmed, when H is dropped or when it is
disabled or flushed.

The aided frames of a beam are counted in its own strobes while it is
enabled, aided and not confirmed, one frame per ``frame_beats`` x 16
strobes, and the count restarts whenever one of these conditions fails. The
limit is reached at the end of the frame that brings the count to
``aided_limit``, unless the beam is confirmed in that cycle. The count
saturates at 255, and when ``aided_limit`` is written below the count the
limit is reached at the end of the next frame.

Phasor pull-in
--------------

Under crosstalk the phase of a single crossing says little about the
frequency, but its drift over many crossings does. Every member turns the
phase error of each crossing into a unit phasor, sums the phasors over blocks
of 2^b strobes, and adds up the product of each block sum with the conjugate
of the block sum before it. The angle of such a product is the phase drift
over one block. The unit holds S for a shot, sums the products of every member
and window, and then moves S once by the angle of that sum. Because S does not
move during a shot, the products of all members and windows add up
coherently. Shot s (0 to 2) uses b from ``HF_PULL.block0``, ``block1`` or
``block2``, and the move of shot ``shots`` - 1 makes H provisional.

Member sums
~~~~~~~~~~~

The sums are kept in ``nrc_timing``, one set per beam, and are built only when
its parameter ``HF_EN`` is 1 (``nrc_rdc4``). Every rule below is taken in one
cycle t of the loop from ``hf_i`` as it arrives in t, the loop hold of t,
``clear`` (``flush_i`` or ``timing_en`` low) and the loop registers. b is
``hf_i.block`` and w is ``hf_i.window``.

.. code-block:: text

   live   = hf_i.pull and state is PULL_IN and not clear and not hf_i.start
   count  = live and not hold
   q      = pd_error_q[22:16]
   p      = ((q + 1) mod 128) >> 1
   (u, v) = (Cos[p], Sin[p]) when count and pd_valid_q, else (0, 0)
   strobe = count and strobe_i.valid
   next   = c + 1
   wend   = strobe and next = 2^w
   bend   = strobe and (next mod 2^b = 0 or wend)

``pd_error_q`` (e) is the phase error of the crossing reported in t, in NCO
LSB, so p equals ((e + 2^16) >>> 17) mod 64, the phase of the crossing over a
nominal period of 4 samples in 64 steps, rounded to the nearest step. The
phasor table holds Cos[p] = round(127 cos(2 pi p / 64)) and
Sin[p] = round(127 sin(2 pi p / 64)), 8 bits signed. It is generated by
``rtl/timing/gen_phasor_table.py``.

The state of a beam is the block accumulator (Ax, Ay), the strobe count c of
the window, the last block sum (Xc, Yc) with its flag ``cur``, the block sum
before it (Xp, Yp), the window product sum (Wr, Wi) and the product pipeline.
At the end of t, by the first case that applies:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - case
     - update
   * - not ``live``
     - c = 0, (Ax, Ay) = (2^(b-1), 2^(b-1)), ``cur`` = 0, (Wr, Wi) = 0, and
       the product pipeline is emptied
   * - ``live`` and hold
     - (Ax, Ay) = (2^(b-1), 2^(b-1)) and ``cur`` = 0. c, (Wr, Wi) and the
       pipeline keep their values
   * - ``bend``
     - Xc = (Ax + u) >>> b and Yc = (Ay + v) >>> b, (Xp, Yp) takes the old
       (Xc, Yc), ``cur`` = 1 and (Ax, Ay) = (2^(b-1), 2^(b-1)). A product
       enters the pipeline when ``cur`` was 1 in t
   * - otherwise
     - (Ax, Ay) = (Ax + u, Ay + v)

In the last three cases c becomes 0 with ``wend``, ``next`` with ``strobe``,
and keeps its value otherwise. The accumulators start at 2^(b-1), so the shift
by b rounds the block sum to the nearest integer, halves upward. The crossing
of a cycle whose strobe ends a block belongs to the block that ends. A hold
empties the current block and forgets the block sum before it, and the window
resumes its count when the hold ends. The last block sum is kept across a
window end, so every block end of a window gives a product except the first
after a start, a hold or a cycle without ``live``. A window end is always a
block end, so with w below b a window is one block.

The product of a block end in t is formed from the block sums written at the
end of t:

.. code-block:: text

   re = Xp * Xc + Yp * Yc
   im = Xp * Yc - Yp * Xc

The partial products of the low six and the high six bits of Xc and Yc are
formed in t + 1, the four products in t + 2 and (re, im) in t + 3, and
(Wr, Wi) takes (Wr + re, Wi + im) at the end of t + 4. A window end in t
closes the window at the end of t + 4. ``hf_o.phasor`` is then high for the
one cycle t + 5, with ``phasor_re`` = Wr + re and ``phasor_im`` = Wi + im
(re and im of the block that ended in t, 0 if it gave no product), and
(Wr, Wi) restarts at 0. ``phasor_re`` and ``phasor_im`` are 0 while
``phasor`` is low. A cycle without ``live`` in t + 1 to t + 4 empties the
pipeline, so that window gives no result. A hold does not touch the pipeline.

A block holds at most 5 (2^b + 1) + 8 crossings, because the phase detector
reports at most one crossing per cycle with valid samples and the period in
``PULL_IN`` is at most 4.125 samples, which at 8x is at most five such cycles
per strobe. The widths follow from that bound with b from 2 to 7 and w up to
12:

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - value
     - bits
     - bound
   * - Ax, Ay
     - 18
     - 127 x 653 + 64 < 2^17 at b = 7
   * - Xc, Yc, Xp, Yp
     - 12
     - 1,048 at b = 2
   * - re, im
     - 23
     - 2 x 1,048^2 < 2^22
   * - Wr, Wi, ``phasor_re``, ``phasor_im``
     - 33
     - 2^(12-2) products per window, below 2^32

Nothing wraps in these widths. The RTL checks the accumulator bound.

Shots
~~~~~

The unit gathers results while it is not computing an angle. A result
offered by any beam in cycle u is counted when the unit gathers in u and no
start was issued in u - 1 or u - 2 (see Start below), because the beams see a
start two cycles after it is issued. The counted results of u are summed in
pairs by the end of u and in total by the end of u + 1, and the total is added
to the shot sum (Tr, Ti, 40 bits signed) at the end of u + 2.

With k the number of results counted in u and g the count of the shot before
u, u is the last cycle of the shot when the results of u may be counted and
g + k >= N x n, with N = ``shot_results`` (0 acts as 1) and n the number of
members, both of that cycle. A shot therefore takes N windows of each member,
and its length does not depend on n. When n falls during a shot, the shot
can end in a cycle without a result. Every result of u is counted, so a shot
can hold up to 4N + 3 results with four beams, 127 at most. A result is below
2^(12-2) x 2 x 1,048^2, so 127 of them stay below 2^39. g is then
cleared, the unit stops gathering, and the angle of the shot sum is taken as
follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - step
   * - u + 3 to u + 18
     - one normalization step per cycle: when Tr or Ti lies outside
       [-2^23, 2^23), both are shifted right by one bit (>>> 1), else when
       both lie within [-2^22, 2^22), both are shifted left by one bit.
       Sixteen steps bring any shot sum within 24 bits, and a sum of at
       least 2^6 to at least 2^22, so that a small sum keeps its precision
       through the rotations
   * - u + 19
     - x = Tr, y = Ti and z = 0, or x = -Tr, y = -Ti and z = 2^19 (half a
       turn) when Tr < 0. x and y are 26 bits signed, and z is 20 bits in
       units of 2^-20 turn and wraps modulo 2^20
   * - u + 20 + i, for i = 0 to 15
     - when y >= 0: x + (y >>> i), y - (x >>> i) and z + A[i], otherwise
       x - (y >>> i), y + (x >>> i) and z - A[i], all three from the values
       before the step
   * - u + 36
     - theta = bits 19:4 of (z + 8) mod 2^20, a signed fraction of a turn
       in 16 bits (2^16 per turn), or 0 when Tr and Ti were both 0 in u + 19
   * - u + 37
     - the move cycle, see below

A[i] = round(2^20 atan(2^-i) / (2 pi)), so A[0] to A[15] are 131072, 77376,
40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10 and 5.
The table is generated with the phasor table.

*Move.* One turn of drift over a block of 2^b strobes is a period error of
4 / 2^b samples, that is 2^(35-b) integrator LSB, so the moved value is
m = S + theta x 2^(19-b), exact, with b of the shot, limited to the pull-in
range of +-2^30. In the move cycle of shot
s, H becomes provisional with the moved value when s + 1 >= ``shots`` (0 acts
as 1, the value is read in that cycle), and the shot number becomes 0.
Otherwise the shot number becomes s + 1. A start is issued in every move
cycle.

*Start.* A start is issued in the move cycle, in the first cycle after reset
and in every cycle in which n is 0, which covers ``aid_en`` clear, H valid and
a drop. n = 0 takes precedence
over a move in the same cycle, so the angle is dropped and S follows the rules
below. At the end of a start cycle:

- the shot number becomes 0 (after reset, with n = 0 or after the last
  shot) or s + 1 (any other move),
- b becomes the block field of the new shot from ``HF_PULL`` of that cycle
  (values below 2 act as 2), and w becomes ``win_shift`` (values above 12
  act as 12),
- g, the shot sum and its pair and total sums are cleared, and the unit
  gathers again.

``aid_o.start`` is high in the second cycle after the start cycle, together
with the new ``block`` and ``window``. A write of ``block0`` to ``block2`` or
``win_shift`` therefore acts at the next start, while ``shots`` and
``shot_results`` are read in the cycle they are used. While the set is empty a
start is issued in every cycle, and ``aid_o.start`` stays high.

*S.* S is written at the end of every cycle t as the first of these that
applies:

1. zero when ``aid_en`` is clear in t or a drop is decided in t,
2. unchanged when H is valid in t,
3. when n is 0 in t, unchanged if a beam is held in ``PULL_IN`` while active,
   not alone and ``aid_en`` is set, else zero,
4. the moved value in the move cycle,
5. unchanged.

Recovery after a common speed step
----------------------------------

A speed step common to every beam moves the beams together. While a step
stays inside the window, the confirmed beams keep their marks and H follows
them by its steps. A step beyond the window takes every aided beam out of
``TRACK``, through its phase errors or at its first update at the edge, and
the window then holds it at the edge in ``ACQUIRE`` with its reacquisition
span open. Each exit ends that beam's confirmation. A beam that slips or
misses a mark at its edge drops H, and so does the loss of the last
confirmed beam. Every beam that is not kept (see *Drop*) then returns to
shared pull-in with its reacquisition span open, whether it was in
``ACQUIRE`` or ``TRACK``.

Until a beam leaves ``TRACK``, its bits after the step are erased only by
its reacquisition flag, exactly as without aiding (see *Beam datapath*,
section Reacquisition flag). The recovery bound is counted from the first
slip or counted miss after the step. With F the frame
length in bits (``FRAME_LEN.frame_beats`` x 16), w the search window
(``FRAME_CTRL.window``) and L the loss limit (``FRAME_CTRL.loss_limit``):

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - phase
     - bound in bits
   * - the framer reports the slip or miss, and H is dropped in that cycle
     - F + w
   * - shared pull-in and phase lock from a ±2 % offset (the sequencer's
       acquisition budget)
     - 820
   * - a mark inside the window or a realignment after sync loss, which
       closes the span
     - (L + 1) x F + w
   * - total
     - (L + 2) x F + 2w + 820, which is 6,972 at the reset values

With the reacquisition setting of *Beam datapath* for crosstalk
(``reacq_level`` 32 written once the canceller has converged, ``guard_pre`` 63
and ``reacq_confirm`` 1, section Error level under crosstalk), every bit
between the step and the end of the span must be correct or erased. At the
reset ``reacq_level`` of 0 the error tests of the reacquisition flag are off,
and the first bits after the step are left unerased. The second phase assumes
that shared pull-in meets the acquisition budget, which it does not yet do
under crosstalk (see *Known issues*,
Weaknesses). The bound is derived from the rules above and has not been measured.
The top-level tests ``top4/hf_rate_step_1`` and ``top4/hf_rate_step_2`` apply
common steps of 1 % and 2 % under crosstalk and check it. ``top4/hf_rate_step_5``
repeats the 2 % step on another seed, ``top4/hf_rate_step_6`` runs it with aiding
off and ``top4/hf_rate_step_7`` steps 2 % the other way. Under crosstalk the
error tests of the reacquisition flag keep an outer beam in spans while it is
locked, so such a beam can miss the bound (see *Known issues*, Weaknesses).

Timing
------

Every state register of the unit is written at the end of a cycle from the
inputs and ``cfg_i`` of that cycle, and ``status_o`` shows it from the next
cycle. ``aid_o`` is a further register stage, so in cycle *u* it carries
what ``status_o`` shows in *u* - 1, with ``low`` and ``high`` formed from H
and ``window`` of *u* - 1. Loads, limits and the value that a member follows
therefore always come with the H and the window they belong to. A beam is
aided, a member or ordered back as follows.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - inputs in cycle *t*
     - effect
   * - membership: ``aid_en``, H invalid and the beam not alone (as
       ``status_o`` shows in *t*), ``active``, ``pull_in`` and not ``held``
     - ``HF_STATUS.shared_set`` and ``aid_o.member`` in *t* + 1, and n of
       *t* for a start and the rules of S
   * - ``phasor`` of the beams
     - counted in *t*, in the shot sum at the end of *t* + 2. When *t* is
       the last cycle of a shot, S moves at the end of *t* + 37 and shows in
       *t* + 38, and so does a provisional H after the last shot
   * - a start in *t* (n = 0 or a move)
     - ``HF_STATUS.shot`` in *t* + 1, ``aid_o.start``, ``block`` and
       ``window`` in *t* + 2
   * - ``mark``, ``lost``, ``active``, ``state`` and ``aid_en``
     - confirmed set in *t* + 1, H confirmed in *t* + 1 on the first
       confirmation, taking ``acc`` of *t* if H was invalid
   * - a drop decided in *t* (causes below)
     - H invalid, S zero and the sets cleared in *t* + 1. ``aid_o.valid``
       and ``aid`` fall in *t* + 2, and ``aid_o.restart`` is high in
       *t* + 2 only
   * - aided limit reached in *t* while H is confirmed
     - ``alone_set`` in *t* + 1, ``aid_o.aid`` falls and ``restart`` is
       high in *t* + 2
   * - ``strobe``
     - counted in the cycle it is high, against the frame length of
       ``frame_beats_i`` in *t* - 1

The drops are decided from ``status_o`` of cycle *t* and the inputs of *t*.
(a) H is confirmed and no beam would be confirmed after the events of *t*.
(b) A beam shown as confirmed is not confirmed after the events of *t* while
its ``at_edge`` is set in *t*. (c) H is provisional and a beam reaches its
aided limit in *t*. (d) H is valid and ``aid_en`` is clear in *t*.

S and the shots follow the rules of Phasor pull-in, with the cycles given
there.

While H is confirmed, the unit alternates between a pick cycle and an apply
cycle, starting with a pick in the first cycle in which ``status_o`` shows H
confirmed. A pick in cycle *p* takes the next confirmed beam after the one
picked last, as shown in *p*, and stores ``acc`` of *p* less H. The apply in
*p* + 1 adds that difference shifted by ``step_shift`` of *p* + 1, and the new
H shows in *p* + 2. A drop in *p* or *p* + 1 cancels the step.

H is written at the end of a cycle by the first of: a drop, a first
confirmation, the move of the last shot, an apply.

Events in one cycle
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - events
     - outcome
   * - two beams confirmed in one cycle
     - both join the confirmed set; if H was invalid it takes the
       lower-numbered beam's integrator
   * - one beam stops being confirmed while another is confirmed
     - the set after both events decides whether it is empty
   * - phasor results of several beams in one cycle
     - all of them are counted, and the shot ends in that cycle when the
       count reaches ``shot_results`` times n
   * - an enable, flush, hold or mode change during shared pull-in
     - membership and n follow the beams' states in that cycle. A flushed
       or disabled beam leaves the set and rejoins after the flush, with its
       integrator at S. A mode change flushes the beam behind the
       pre-equalizer and acts as a flush. A held beam leaves the set with its
       integrator frozen and rejoins when its hold ends
   * - an APB write of ``HF_CTRL`` while H is valid
     - the new fields act from the next cycle; ``aid_en`` written 0 drops H
   * - a drop and a confirmation in one cycle
     - the drop wins and ends every confirmation run, the new one included.
       The newly confirmed beam counts as not confirmed for the orders
   * - a confirmed beam lost in the cycle of a drop (the drop's own cause
       included)
     - the beam is ordered back to ``PULL_IN``
   * - every member held in one cycle
     - the set is empty and n is 0, S keeps its value, the shots restart,
       and each beam rejoins when its own hold ends
   * - a hold of one member while others run
     - its block is emptied and its block sum before is forgotten, its window
       resumes its count after the hold, and a result already in its product
       pipeline still reaches the unit
   * - a hold ending in a cycle in which a member has a run-length window
       result
     - the loop follows S only from the next cycle, so it applies the result
       to its own integrator and can leave ``PULL_IN`` on it. The unit
       ignores the result
   * - the set becomes empty while an angle is computed
     - the angle is dropped, S follows the rules for an empty set, and the
       shots restart at 0
   * - a first confirmation during a shot
     - H becomes confirmed, n is 0 from the next cycle and the shots
       restart. In a move cycle the confirmation sets H, and S still moves
   * - results offered during an angle, within two cycles after a start, or
       while H is valid
     - not counted
   * - a write of ``HF_PULL`` during a shot
     - the block fields and ``win_shift`` act at the next start, ``shots``
       and ``shot_results`` from the next cycle. A ``shots`` value at or
       below the current shot makes its move the last
   * - a beam reaches its aided limit in the cycle it is confirmed
     - the confirmation wins, with no drop and no return alone
   * - ``aid_en`` written 0 while H is invalid
     - no drop and no orders. S, the runs, the membership and the shots
       clear
   * - an enable or flush of a beam that runs alone
     - a flush or disable ends running alone; the beam starts aided or as a
       member when it runs again

Assertions
----------

The RTL checks that a confirmed H has a non-empty confirmed set and a valid
H, that an invalid H reads 0, that running alone needs a confirmed H and
never meets membership, that S and a provisional H stay within the pull-in
range, that a provisional H does not move, that a cleared ``aid_en`` leaves H
invalid and S zero, that a drop clears the sets, that a step moves H toward
the picked integrator and never past it, and that every order back comes from
a drop or a limit. It also checks that a valid H has a source (a
confirmed H a non-empty confirmed set, a provisional H the value of S) and
becomes valid only on a first confirmation or the move of the last shot, that
a held beam is neither a member nor counted, that S does not move while the
set is empty only by holds, that an aided beam sees H valid, and that a
beam lost in the cycle of a drop is ordered back. For the events in one cycle it checks that a first
confirmation takes the lower-numbered beam, that a provisional H keeps its
value when confirmed, that a loss together with a confirmation keeps H
confirmed, that a drop beats a confirmation, that the last move takes the
moved S, and that a confirmation beats the last move. For the shots it checks
that S moves only in a move cycle while the set is not empty, that the shot
number stays below 3 and is 0 while the set is empty, that nothing is
counted outside gathering, that a start clears the shot sum and the count,
that the shot sum does not overflow, and that the angle engine rotates a
normalized sum and keeps x non-negative. In ``nrc_timing`` it checks that the block accumulators keep their
bound, that a beam that is not ``live`` holds empty sums and offers no result,
and that a hold does not count. The unit testbench that runs them is
described in the test plan, section Head frequency unit. Cover points mark
each drop cause, two confirmations in one cycle, a loss with a confirmation,
a beam going alone, a shot that ends with more results than
``shot_results`` times n, an angle dropped by an empty set, and a provisional H with
n = 1 to ``NUM_BEAMS``.

Field choice
------------

The fields were studied in the floating-point receiver on a head of four
tracks, each neighbour at -16 dB, skews within 8 bits, a common offset of
+2 % or -2 % and track rates within 0.1 % of it, so that the bit rates of one
head differ by up to 0.2 %. The design accepts that spread between the beams
of one head, and no wider. The study script is ``dv/model/head_freq.py``.
Its variants are every beam on its own loop (``single``), the design as
specified (``aided``), two changes of the run-length detector (``same`` and
``same+drop``), and the phasor pull-in in shots (described below). A phasor
variant is named ``phasor-B-R-W``, where B gives the block shift of each shot
in a row of digits, R is ``HF_PULL.shot_results`` (windows of each member) and
W is ``HF_PULL.win_shift``, and ``phasor`` alone is ``phasor-344-4-8``. Every
run of the study has four members, so a shot sums 4R member windows. The
suffix ``-fixed`` takes the fixed-point forms of the RTL, and ``-clamp``
limits a shot's move to the pull-in range, as the unit does. Without it a
move beyond the range restarts S from zero.
The runs were:

- ``head_freq.py dv/tests/cases/pr3443_nominal.json --osr 4 --snr 15 --jobs 2``
  with the variants ``single``, ``aided``, ``same`` and ``same+drop``, seeds
  1 to 10, and the same at 26 dB for seeds 1 to 3 (20,000 bits per point),
- the same command with ``--variants`` set to ``aided`` and ``phasor`` at 4x,
  15 and 26 dB, seeds 1 to 10, and at 8x, 15 and 26 dB, seeds 1 to 5,
- the study of ``HF_PULL`` below, with 4,000 bits per point and seeds 1 to
  10 at every point, in runs of this form::

    head_freq.py dv/tests/cases/pr3443_nominal.json --osr 4 8 --snr 15 26 \
        --seeds 1 2 3 4 5 6 7 8 9 10 --bits 4000 --jobs 3 \
        --timing '{"settle_thr": 256}' --names phasor-345-1-8 phasor-356-1-8

  with ``--offset 2.5`` for a common offset of 2.5 %, ``--frame-len 2048``
  for frames of 2,048 bits, and ``--timing`` changed for the settle test.
  The script gives ``settle_thr`` in units of 32 NCO LSB, so 256 is the
  8,192 NCO LSB per block of 64 updates that the ``hf_cold`` tests write
  (``TIM_SETTLE.settle_thr`` 32). The first two runs had the receiver's
  default of 1,024 NCO LSB. ``head_freq.py CASE --summary RESULT`` prints the
  figures of the table from a result file.

The variants ``same`` and ``same+drop`` were not run at 8x, and ``single``
was not run at 8x or at 26 dB beyond seed 3.

With the run-length detector as specified, the shared pull-in does not end
within the window. The provisional H locks at bits 250 to 915, at the first
windows that can pass the lock test, because under crosstalk one window
cannot tell a loop 2 % off from one on frequency. The crossing phase is
almost uniform over the bit, the residual between consecutive crossings
wraps at half a period, and the window mean follows only -3 % to +31 % of
the true drift at 15 dB, against 60 % to 140 % without crosstalk at 26 dB
(``model/test_window_result_follows_the_offset_under_crosstalk`` and
``_without_crosstalk``). Pairing crossings of one direction and dropping the
runs shorter than the minimum together with their neighbours did not bring
H within the window at 15 dB either, and at 26 dB only on one of three
seeds each.

The phasor pull-in removes that bias. Every member turns the phase error of
each crossing into a unit phasor, sums it over blocks of 2^b strobes and adds
the product of each block sum with the conjugate of the one before. S is held
for a shot of ``shot_results`` windows of 2^w strobes of each member (w =
``win_shift``), and at the end of the shot it moves once by the angle of the
summed products, one turn being a drift of 4 samples over one block. The drift
over one block must stay below half a turn, which bounds the frequency error
that a shot can take to 6.25 % at b = 3, 3.1 % at b = 4, 1.6 % at b = 5 and
0.8 % at b = 6. The first shot starts from the full offset, and a later shot
from what the shot before left. In the variants without ``-clamp`` a shot that
would have moved S beyond the pull-in range of 3.1 % restarts S from zero, and
the next shot again starts from the full offset. The first runs used three
shots with b = 3, 4 and 4 and four windows of 256 strobes per member, which make H
provisional near bit 3,070.

.. list-table::
   :header-rows: 1
   :widths: 16 12 36 36

   * - point
     - variant
     - H off the worst beam's rate (median, max, seeds within 0.4 %)
     - beams in ``TRACK``, without a slip, confirmed
   * - 4x, 15 dB
     - ``aided``
     - 1.99 %, 4.86 %, 0 of 10
     - 0, 0, 0 of 40
   * - 4x, 15 dB
     - ``same+drop``
     - 2.45 %, 4.61 %, 0 of 10
     - 0, 0, 0 of 40
   * - 4x, 15 dB
     - ``phasor``
     - 0.33 %, 3.92 %, 6 of 10
     - 4, 2, 2 of 40
   * - 4x, 26 dB
     - ``aided``
     - 0.90 %, 2.02 %, 0 of 10
     - 4, 4, 2 of 40
   * - 4x, 26 dB
     - ``phasor``
     - 0.15 %, 0.29 %, 10 of 10
     - 33, 31, 31 of 40
   * - 8x, 15 dB
     - ``aided``
     - 1.33 %, 4.29 %, 0 of 5
     - 1, 1, 0 of 20
   * - 8x, 15 dB
     - ``phasor``
     - 0.26 %, 0.53 %, 4 of 5
     - 3, 2, 2 of 20
   * - 8x, 26 dB
     - ``aided``
     - 0.65 %, 1.98 %, 0 of 5
     - 0, 0, 0 of 20
   * - 8x, 26 dB
     - ``phasor``
     - 0.11 %, 0.16 %, 5 of 5
     - 18, 17, 17 of 20
   * - 4x, 15 dB
     - ``single``
     - no H
     - 39, 10, none of 40 (9,000 slips in all)

At 15 dB the settle test keeps most aided beams out of ``TRACK`` even with
H within 0.2 % (seeds 6 and 9). Two of their eight beams entered it within
20,000 bits with a threshold of 1,024 NCO LSB per block of 64 updates and four
with 2,048.
With the settle test off all eight entered at bits 3,487 to 5,703, and then
slipped 0 to 41 times.

The schedules of ``HF_PULL`` were measured at 4x and 8x, 15 and 26 dB, with
1,024-bit frames and the settle test at 8,192 NCO LSB, unless the setting
says otherwise. In every cell the figures are the median and maximum of H
off the worst beam's rate in percent, the seeds of 10 whose H lies within the
window of every beam, and the beams of 40 whose first sync mark ends by bit
3,000. A setting gives the block shifts of the shots and ``shot_results``,
then any other offset, ``fixed`` or ``clamp`` for the suffixes, the settle
threshold in NCO LSB or the frame length. The window is 256 strobes, so a
shot of 1 is one window of each of the four members.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - setting
     - H at bit (median, max)
     - 4x, 15 dB
     - 4x, 26 dB
     - 8x, 15 dB
     - 8x, 26 dB
   * - 3 4 4, 4
     - 3,068, 3,167
     - 0.34, 2.19, 6, 0
     - 0.11, 0.22, 10, 0
     - 0.22, 0.56, 8, 0
     - 0.15, 0.22, 10, 0
   * - 3 4 4, 1
     - 767, 785
     - 0.56, 4.60, 4, 5
     - 0.27, 0.87, 7, 29
     - 0.46, 3.18, 4, 5
     - 0.37, 0.59, 5, 21
   * - 3 4 5, 1
     - 767, 785
     - 0.60, 4.98, 5, 10
     - 0.16, 0.28, 10, 37
     - 0.63, 2.07, 2, 3
     - 0.15, 0.27, 10, 39
   * - 3 4 5, 1, fixed
     - 768, 786
     - 0.57, 4.98, 5, 10
     - 0.15, 0.27, 10, 37
     - 0.59, 2.02, 3, 4
     - 0.15, 0.23, 10, 39
   * - 3 4 6, 1
     - 767, 785
     - 0.72, 4.41, 5, 6
     - 0.11, 2.10, 9, 36
     - 0.35, 2.65, 5, 6
     - 0.10, 0.20, 10, 40
   * - 3 5 6, 1
     - 766, 787
     - 0.30, 3.41, 6, 12
     - 0.12, 0.18, 10, 40
     - 1.83, 3.38, 3, 6
     - 0.09, 0.19, 10, 40
   * - 3 5 6, 1, fixed
     - 766, 787
     - 0.28, 3.41, 6, 15
     - 0.12, 0.18, 10, 40
     - 1.96, 4.53, 2, 3
     - 0.09, 0.20, 10, 40
   * - 3 3 5, 1
     - 767, 790
     - 0.89, 4.98, 3, 7
     - 0.14, 0.26, 10, 39
     - 2.19, 3.48, 1, 1
     - 0.15, 0.30, 10, 38
   * - 3 3 6, 1
     - 767, 790
     - 0.95, 4.70, 5, 8
     - 0.12, 2.10, 8, 32
     - 1.52, 4.32, 3, 4
     - 0.13, 2.10, 9, 36
   * - 3 5, 1
     - 511, 523
     - 0.51, 3.73, 4, 9
     - 0.14, 0.29, 10, 40
     - 1.37, 3.74, 2, 2
     - 0.13, 0.72, 9, 36
   * - 3 4 5, 2
     - 1,534, 1,578
     - 0.32, 2.12, 6, 5
     - 0.09, 0.18, 10, 34
     - 0.36, 4.40, 6, 6
     - 0.10, 0.13, 10, 35
   * - 3 4 6, 2
     - 1,534, 1,578
     - 0.17, 4.99, 7, 9
     - 0.10, 0.12, 10, 35
     - 0.84, 2.63, 5, 7
     - 0.09, 0.13, 10, 35
   * - 3 5 6, 2
     - 1,533, 1,583
     - 0.16, 4.87, 7, 7
     - 0.10, 0.11, 10, 36
     - 2.15, 4.14, 4, 6
     - 0.10, 2.67, 9, 31
   * - 3 4 5, 1, clamp
     - 768, 792
     - 0.46, 4.98, 5, 9
     - 0.16, 0.28, 10, 37
     - 0.47, 4.99, 3, 3
     - 0.14, 0.27, 10, 39
   * - 3 4 6, 1, clamp
     - 768, 792
     - 1.15, 4.41, 4, 6
     - 0.11, 1.15, 9, 36
     - 0.53, 4.97, 4, 5
     - 0.10, 0.20, 10, 40
   * - 3 5 6, 1, clamp
     - 767, 785
     - 0.28, 3.31, 7, 13
     - 0.12, 0.18, 10, 40
     - 0.82, 3.38, 4, 9
     - 0.10, 0.19, 10, 40
   * - 4 4 5, 1
     - 767, 787
     - 0.62, 5.06, 3, 4
     - 0.13, 0.23, 10, 39
     - 0.52, 2.19, 3, 3
     - 0.13, 0.22, 10, 40
   * - 3 4 5, 1, 2.5 %
     - 767, 789
     - 0.58, 3.68, 3, 3
     - 0.14, 0.23, 10, 39
     - 1.90, 3.50, 1, 0
     - 0.11, 4.17, 9, 36
   * - 3 4 5, 1, 2.5 %, fixed
     - 767, 789
     - 0.65, 3.63, 3, 4
     - 0.15, 0.22, 10, 39
     - 1.88, 3.71, 1, 0
     - 0.14, 4.16, 9, 35
   * - 4 4 5, 1, 2.5 %
     - 768, 793
     - 2.09, 3.64, 1, 2
     - 0.12, 0.22, 10, 39
     - 2.42, 3.85, 1, 0
     - 0.15, 1.63, 9, 35
   * - 3 4 6, 1, 2.5 %
     - 767, 789
     - 1.14, 3.40, 4, 10
     - 0.10, 0.18, 10, 40
     - 1.85, 5.07, 3, 3
     - 0.08, 5.55, 9, 36
   * - 3 5 6, 1, 2.5 %
     - 767, 792
     - 1.43, 3.92, 3, 7
     - 0.12, 4.75, 8, 31
     - 2.23, 4.35, 1, 2
     - 0.08, 2.18, 8, 32
   * - 3 3 5, 1, 2.5 %
     - 766, 791
     - 0.98, 3.47, 2, 5
     - 0.16, 3.81, 9, 35
     - 2.20, 3.50, 1, 0
     - 0.13, 3.42, 8, 32
   * - 3 5, 1, 2.5 %
     - 511, 527
     - 1.41, 3.81, 1, 3
     - 0.20, 4.11, 8, 32
     - 2.50, 3.91, 1, 1
     - 0.17, 2.65, 8, 32
   * - 3 4 5, 1, 2.5 %, clamp
     - 767, 799
     - 0.60, 3.85, 3, 7
     - 0.12, 0.21, 10, 38
     - 0.60, 4.57, 4, 3
     - 0.14, 0.25, 10, 40
   * - 3 4 6, 1, 2.5 %, clamp
     - 767, 799
     - 0.31, 4.20, 6, 12
     - 0.11, 0.18, 10, 40
     - 0.64, 5.91, 4, 5
     - 0.08, 0.20, 10, 40
   * - 3 5 6, 1, 2.5 %, clamp
     - 767, 801
     - 0.28, 4.07, 6, 13
     - 0.11, 0.18, 10, 39
     - 2.16, 5.91, 4, 4
     - 0.08, 0.20, 10, 40
   * - 3 5 6, 1, settle 1,024
     - 766, 787
     - 0.30, 3.41, 6, 3
     - 0.12, 0.18, 10, 29
     - 1.83, 3.38, 3, 1
     - 0.09, 0.19, 10, 26
   * - 3 5 6, 1, settle off
     - 766, 787
     - 0.30, 3.41, 6, 18
     - 0.12, 0.18, 10, 40
     - 1.83, 3.38, 3, 9
     - 0.09, 0.19, 10, 39
   * - 3 4 5, 1, frames 2,048
     - 768, 790
     - 0.90, 5.40, 3, 1
     - 0.11, 0.40, 9, 24
     - 0.91, 5.21, 3, 1
     - 0.13, 0.23, 10, 24
   * - 3 4 5, 1, frames 2,048, settle off
     - 768, 790
     - 0.90, 5.40, 3, 4
     - 0.11, 0.40, 9, 28
     - 0.91, 5.21, 3, 3
     - 0.13, 0.23, 10, 33
   * - 3 5, 1, frames 2,048
     - 511, 528
     - 1.42, 4.11, 2, 0
     - 0.11, 0.25, 10, 34
     - 1.33, 3.02, 3, 3
     - 0.10, 2.99, 8, 26

At 26 dB three short shots bring H within the window by bit 800, and the beams
of 3 4 5 then reach ``TRACK`` 546 and 521 bits after H (median, at 2 % and
2.5 %) and 1,582 bits at most. A longer shot makes H more accurate but comes
too late, so that fewer beams find their first mark by bit 3,000. The settle
threshold decides much of the time after H. With 1,024 NCO LSB per block, 3 5 6
brought only 29 and 26 of 40 beams to their first sync, against 40 and 40 with
8,192 NCO LSB and 40 and 39 with the test off. Note that 8,192 NCO LSB lies
above the 2,048 NCO LSB up to which the floating-point receiver keeps noise out
of ``TRACK`` (see ``settle_thr`` below). Run by hand with 8,192 NCO LSB, the
loop of that test entered ``TRACK`` on noise again at bit 19,174 and three
times more by bit 26,000.

At 2.5 % the first shot at b = 3 can overshoot beyond the pull-in range, and
S then restarts from zero. A second shot at b = 5 then meets the whole offset
beyond its ambiguity and moves S the wrong way, which cost 3 5 6 two of ten
seeds at each rate. At b = 4 the second shot meets a restart at 0.4 turn,
and it aliased on one seed at 8x, as for 3 4 6. A third shot at b = 6 aliased
on one seed at 2 %, where the second shot had left 0.98 %. Without the clamp,
shots of 3, 4 and 5 lost the fewest seeds (one of the 40 at 26 dB). Shots of
4, 4 and 5 did as well at 26 dB, but at 2.5 % and 15 dB their H lay within the
window on 1 of 10 seeds at 4x, against 3 for 3 4 5, and b = 4 meets a 2.5 %
offset at 0.4 turn, so the first shot keeps b = 3.

Limiting the move to the pull-in range (``-clamp``) removes the restarts, so
that the next shot starts on the side of the offset. With it 3 5 6 brought H
within the window on every seed at 26 dB and 159 of the 160 beams at 26 dB to
their first sync at both offsets, against 154 for 3 4 5 with the clamp and
151 for 3 4 5 without it. At 15 dB it brought H within the window on 7 and 6
of 10 seeds at 4x (2 % and 2.5 %) and on 4 of 10 at 8x. The clamp is the rule
of the unit (see Phasor pull-in). On the channel of ``make xtalk``, one seed
from 15 to 21 dB with 200,000 bits per point, shots of 3, 5 and 6 with one
window of 256 strobes per member left H at an
edge of the pull-in range, 2.9 % to 3.3 % off every rate, at 15 to 19 dB, and
within 0.14 % at 20 and 21 dB (*Known issues*, Targets).

No schedule meets a first sync by bit 3,000 for every beam. At 26 dB with
1,024-bit frames shots of 3, 5 and 6 with the clamp miss one beam of 40 (4x at 2.5 %). Shots of
3, 4 and 5 without the clamp miss 3 and 1 of 40 beams at 2 % and 1 and 4 at
2.5 %. Three of their misses slipped after entering ``TRACK``, one never entered it
with H 0.26 % off its rate, one entered it at bit 1,934 and found its first
mark at bit 3,936, and the four beams at 8x and 2.5 % had the aliased H. With
frames of 2,048 bits the first mark lies between bits 1,024 and 2,047 and the
next one after bit 3,000, so only 24 of 40 beams at each rate found their first
mark by bit 3,000 with shots of 3, 4 and 5. ``TRACK`` came at bits 1,283 and
1,262 (median, 4x and 8x) and 2,237 and 2,313 at most. With the settle test off
28 and 33 found it, and two shots (3 5) brought 34 and 26, with H provisional
by bit 528 but outside the window on 2 of 10 seeds at 8x. At 15 dB no schedule
brings H within the window reliably. Under crosstalk the crossing phases are
nearly uniform, so the products of short blocks carry little of the drift, and
a shot of 4 windows often moves S by a wrong amount or restarts it. The four
windows per member of the first schedule bring H within the window on 6 and 8 of 10 seeds
at bit 3,070, too late for the mark.

The fixed-point forms of the RTL (``-fixed``) take the phase error in NCO LSB,
the index ((e + 2^16) >>> 17) mod 64 into the table of 127 cos and 127 sin over
64 steps, the nominal period of 4 samples for the move, and the angle rounded
to 2^-16 turn. The phase and the move over the nominal period cancel except
where the phase error wraps at half the NCO period, so the estimate of a shot
is scaled by 4 / period. That is exact in the first shot, where S is zero, and
about 2 % off in the later shots, which correct only what the first one left.
With shots of 3, 4 and 5, H differed from the floating-point H by 0.007 %
(median) and 0.073 % at most at 26 dB, and by 0.02 % and 0.22 % at 15 dB, over
both offsets. The counts of 3 4 5 change by at most one seed or one beam, and
those of 3 5 6 by up to three beams at 15 dB, where the runs part after H. The
approximations therefore do not change the result. A block sum is kept exact in
the model.

A run of shots of 3, 4 and 5 without the clamp over 20,000 bits (``--bits
20000``, which draws other data) brought 40 and 39 of 40 beams at 26 dB (4x and
8x) to their first sync by bit 3,000, and every beam was confirmed, 34 and 38
of them without a slip. At 15 dB H lay within the window on 4 and 5 of 10
seeds, 6 and 5 beams found their first mark by bit 3,000, and the 25 and 27
beams that entered ``TRACK`` slipped 760 and 867 times in all. The fixed-point
forms gave the same counts at 4x, and at 8x 3 beams against 5 at 15 dB and 38
against 39 at 26 dB.

The schedules above end their three shots near bit 770 with four members.
The calibration sequencer gives the pull-in the 640 bits of steps 1 to 3
(*Calibration sequencer*, section Acquisition with head frequency aiding),
with one to four members. A shot therefore takes ``shot_results`` windows of
each member, and the reset value is the variant ``phasor-356-1-7-clamp``. In
the RTL each shot then takes the window, the
start and about 45 cycles of the product pipeline, the sum and the angle, and H
became provisional 456 bits after the shared set formed at 4x and 405 bits
after it at 8x (``hf_cold_4x_26db`` and ``hf_cold_8x_26db``).

A window of 128 strobes holds half the blocks of one of 256, so at b = 6 a
member gives one product per shot instead of three. The cost was measured with
the study command above (``--osr 4 8 --snr 15 18 21 26``, seeds 1 to 10,
4,000 bits, the receiver's settle threshold of 1,024 NCO LSB), with these
figures: the median bit of H, the seeds of 10 whose H lies within the window of
every beam, and the seeds whose first shot left the worst beam more than 1.6 %
off, which the shot of b = 5 after it cannot take without ambiguity.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - setting
     - H at bit
     - 15 dB
     - 18 dB
     - 21 dB
     - 26 dB
     - first shot off
   * - 3 5 6, 1, 256 strobes, 4x
     - 769
     - 7
     - 9
     - 10
     - 10
     - 2
   * - 3 5 6, 1, 128 strobes, 4x
     - 384
     - 5
     - 7
     - 9
     - 10
     - 4
   * - 3 4 5, 1, 128 strobes, 4x
     - 383
     - 3
     - 5
     - 9
     - 10
     - 4
   * - 3 5 5, 1, 128 strobes, 4x
     - 384
     - 2
     - 5
     - 9
     - 10
     - 4
   * - 3 5 6, 1, 256 strobes, 8x
     - 768
     - 4
     - 6
     - 9
     - 10
     - 6
   * - 3 5 6, 1, 128 strobes, 8x
     - 382
     - 4
     - 7
     - 7
     - 8
     - 7
   * - 3 4 5, 1, 128 strobes, 8x
     - 384
     - 6
     - 5
     - 7
     - 8
     - 7
   * - 3 5 5, 1, 128 strobes, 8x
     - 382
     - 5
     - 5
     - 7
     - 7
     - 7

The shorter windows make H provisional in half the time and lose 8 of the 80
seeds. Every seed whose first shot left more than 1.6 % ended outside the
window. The other losses came from later shots with too few products, such as
seed 10 at 8x and 26 dB, where the second shot left H 2.8 % off. Shots of 3, 4
and 5 or of 3, 5 and 5 on windows of 128 strobes brought fewer seeds within
the window (53 and 50 of 80, against 57). The settle threshold of
these runs keeps most beams out of ``TRACK``, so their first syncs are not
compared.

Windows of a length of their own in each shot were studied in the same way
(seeds 1 to 10 at 4x and 8x, 15 to 26 dB), with 1,500 bits per point, which
draws other data than the runs above. The study
script takes one window shift per shot, separated by dots (``phasor-356-1-6.7.7``
for windows of 64, 128 and 128 strobes), which the unit does not offer. The
figures are the median bit of H and the seeds of 10 whose H lies within the
window of every beam.

.. list-table::
   :header-rows: 1
   :widths: 24 12 16 16 12

   * - windows of the shots (strobes)
     - H at bit
     - 4x, 15 18 21 26 dB
     - 8x, 15 18 21 26 dB
     - of 80
   * - 128, 128, 128 (reset)
     - 384
     - 2, 4, 8, 9
     - 2, 5, 8, 9
     - 47
   * - 64, 128, 128
     - 320
     - 4, 6, 9, 9
     - 4, 6, 6, 7
     - 51
   * - 64, 128, 256
     - 448
     - 3, 8, 9, 9
     - 4, 5, 7, 7
     - 52
   * - 128, 128, 256
     - 512
     - 3, 6, 8, 9
     - 2, 4, 8, 10
     - 50
   * - 256, 256, 256
     - 768
     - 8, 9, 10, 10
     - 4, 9, 10, 10
     - 70

Only windows of 256 strobes in every shot bring H within the window on most
seeds under crosstalk, and they make H provisional near bit 770, too late for
the acquisition budget with the settle test on. A shorter first shot costs
little accuracy. A build of the unit whose first shot took half the window
(64, 128 and 128 strobes) made H provisional at bit 418 of the sequencer's count
at 4x and 378 at 8x, against 486 and 445 at the reset value. With it
``aided_cal_8x_four_settle`` reached phase lock by bit 789 and the eight other
``aided_cal`` runs by bit 661, but beam 0 of ``aided_cal_4x_four_settle`` was
first seen in phase lock at bit 837. ``hf_phasor_4x_plus2_xtalk``,
``hf_cold_dropout`` and ``hf_lock_loss_step_seed2`` met their checks, while
``hf_rate_step_1`` left one bit wrong and unerased on beam 0. The unit therefore keeps one window length for
every shot. No schedule of these shots is known that meets the budget with the
settle test on and also passes the crosstalk tests that passed with windows of
256 strobes.

The reset values of ``HF_PULL`` (see Registers) were chosen from these runs for
the reasons below. The run over 20,000 bits, the runs with 2,048-bit frames and
the fixed-point forms were not repeated with them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``HF_PULL`` field
     - reason
   * - ``block0``
     - the first shot starts from the full offset, 2.5 % at most
   * - ``block1``
     - the clamp leaves S on the side of the offset after the first shot, so
       the second shot meets what is left within the 1.6 % of b = 5
   * - ``block2``
     - with the clamp, 159 of 160 beams at 26 dB found their first sync by
       bit 3,000, against 154 for shots of 3, 4 and 5
   * - ``shots``
     - two shots left H outside the window on one or two seeds at 26 dB
   * - ``shot_results``
     - one window of each member, whatever the number of members
   * - ``win_shift``
     - windows of 128 strobes, so that H is provisional about 460 bits after
       the pull-in starts and phase lock can come by bit 820 of the
       sequencer's count. Windows of 256 strobes made H provisional near
       bit 800 with four members

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - field
     - value
     - what was measured
   * - ``window``
     - 131
     - About 0.4 %, twice the spread. An H from the phasor shots lay within
       it on every seed at 26 dB and on 10 of 15 at 15 dB. On the
       ``make xtalk`` channel it lay 0.10 % to 0.54 % off over 15 to 21 dB
       with shots of 3, 4 and 4 and 16 results, and with the reset values
       2.9 % to 3.3 % off at 15 to 19 dB and within 0.14 % at 20 and 21 dB.
       H from
       the specified detector lay outside it on every seed. A wider window
       would not hold an aided beam on frequency, so the reset value is kept.
   * - ``step_shift``
     - 12
     - Not varied. At 26 dB with the phasor pull-in, 31 of 40 beams at 4x
       and 17 of 20 at 8x were confirmed with it. Reset value kept.
   * - ``confirm_frames``
     - 2
     - Not varied, as for ``step_shift``. Reset value kept.
   * - ``aided_limit``
     - 16
     - An H 1 % to 5 % off held all four beams out of ``TRACK`` until the
       drop after 16 frames (16,384 bits at 1,024-bit frames), once per run.
       A shorter limit was not run. Reset value kept.
   * - ``settle_shift``
     - 6
     - With the crosstalk settings and the settle test on, a loop whose 30 dB
       signal gives way to noise at bit 9,000 leaves ``TRACK`` at bit 9,976
       and does not enter it again by bit 30,000
       (``model/test_noise_does_not_enter_track_with_the_crosstalk_settings``).
       The same test with 7 and with 8 entered ``TRACK`` on noise again at
       bits 14,322 and 21,931.
   * - ``settle_thr``
     - 32
     - The floating-point test above passes with thresholds of 512, 1,024 and
       2,048 NCO LSB per block and fails with 4,096, where noise enters
       ``TRACK`` again at bit 21,638. A locked loop in ``ACQUIRE`` at 26 dB
       wanders by a few thousand NCO LSB over a block of 64 updates (*NCO,
       interpolator and timing loop*, section Settled entry to TRACK), so no
       threshold both keeps noise out and lets a locked loop in. The unit of
       the field is 256 NCO LSB, and 64 (16,384 NCO LSB) is the setting for
       acquisition (*Calibration sequencer*, section Acquisition with head
       frequency aiding). The reset value of 32 is kept, and it has no
       effect while ``settle_en`` is clear.
