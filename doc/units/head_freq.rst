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
``nrc_rdc_core`` when ``NUM_BEAMS`` is 2 to 4, and its R(n) table covers
that range.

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
     - ``HF_CTRL`` fields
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
     - a window result of the frequency detector in ``PULL_IN``, whether it
       passes the loop's own lock test, and its step in NCO LSB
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
(``HF_CTRL``, ``HF_STATUS``, ``HF_FREQ``, ``HF_SHARED`` and ``TIM_SETTLE``).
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
of the shared set. A member's integrator follows one shared integrator S
instead of its own window results, and each window result of a member moves
S. The step of a result is scaled by R(n), where n is the number of members
in that cycle: R(1) = 1, R(2) = 1/2, R(3) = 21/64 and R(4) = 1/4. A lone
beam therefore pulls in as fast as on its own loop, and four beams average
the crosstalk of four tracks. Results that arrive in the same cycle are
summed. A sum beyond the pull-in range restarts S from zero, as the
single-beam pull-in does. A beam in a hold leaves the set with its
integrator frozen and is not counted, and it rejoins when the hold ends. S
keeps its value while the set is empty only because its beams are held in
``PULL_IN`` (a scratch across every track), so they rejoin at the estimate
they left. Otherwise S is zero while the set is empty and H is invalid.

*Provisional H.* A member's window result that passes that beam's own
frequency lock test locks the shared estimate. H takes the value of S after
that result and is provisional.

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

With the reacquisition setting of *Beam datapath* (``reacq_level`` 34 written
once locked, ``guard_pre`` 63), every bit between the step and the end of the
span must be correct or erased. At the reset ``reacq_level`` of 0 the error tests
of the reacquisition flag are off, and the first bits after the step are left
unerased. The second phase assumes that shared pull-in meets the acquisition
budget, which it does not yet do under crosstalk (see *Known issues*,
Weaknesses). The bound is derived from the rules above and has not been measured.
The top-level tests ``top4/hf_rate_step_1`` and ``top4/hf_rate_step_2`` apply
common steps of 1 % and 2 % and check it.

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
     - ``HF_STATUS.shared_set`` and ``aid_o.member`` in *t* + 1, and n for
       the results of *t*
   * - ``result``, ``result_good`` and ``step`` of the members
     - S in *t* + 5, and H provisional in *t* + 5 after a lock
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

The shared integrator is a pipeline of one add per stage. The steps of the
member results of *t* are summed in pairs by the end of *t* and in total by
the end of *t* + 1. The total is scaled by R(n) of *t* in two stages, by the
end of *t* + 3, because 21/64 needs two adds (16/64, 4/64 and 1/64). In
*t* + 4 the scaled sum, shifted up by ``ACC_FRAC``, is added to S, and S is
written at the end of *t* + 4 as the first of these that applies:

1. zero when ``aid_en`` is clear in *t* + 4 or a drop is decided in *t* + 4,
2. unchanged when H is valid in *t* + 4,
3. zero when n of *t* was not 0 and the sum lies outside the pull-in range
   of +-2^30,
4. the sum when n of *t* was not 0,
5. unchanged when a beam is a member in *t* + 4, or is held in ``PULL_IN``
   while active, not alone and ``aid_en`` is set,
6. zero.

A lock in *t* makes H provisional at the end of *t* + 4 with the value
written to S, when H is invalid, ``aid_en`` is set and no first confirmation
comes in *t* + 4. The sum of the steps is exact, so scaling the sum equals
scaling every step.

While H is confirmed, the unit alternates between a pick cycle and an apply
cycle, starting with a pick in the first cycle in which ``status_o`` shows H
confirmed. A pick in cycle *p* takes the next confirmed beam after the one
picked last, as shown in *p*, and stores ``acc`` of *p* less H. The apply in
*p* + 1 adds that difference shifted by ``step_shift`` of *p* + 1, and the new
H shows in *p* + 2. A drop in *p* or *p* + 1 cancels the step.

H is written at the end of a cycle by the first of: a drop, a first
confirmation, a lock, an apply.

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
   * - a window result of a member and a lock by another member
     - both results enter S, and H takes S after them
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
     - the set is empty and n is 0, S keeps its value, and each beam rejoins
       when its own hold ends
   * - a hold ending in a cycle in which the beam has a window result
     - the result counts in S. The loop follows S only from the next cycle,
       so it also applies the result to its own integrator and can leave
       ``PULL_IN`` on it
   * - a first confirmation while a lock is in the pipeline
     - the confirmation wins, and the lock finds H valid and is ignored
   * - member results that reach S after H has become valid
     - discarded, S keeps the value H was taken from
   * - a beam reaches its aided limit in the cycle it is confirmed
     - the confirmation wins, with no drop and no return alone
   * - ``aid_en`` written 0 while H is invalid
     - no drop and no orders. S, the runs and the membership clear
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
becomes valid only on a first confirmation or a lock, that a held beam is
neither a member nor counted and gives no result, that S does not move while
the set is empty only by holds, that an aided beam sees H valid, and that a
beam lost in the cycle of a drop is ordered back. For the events in one cycle it checks that a first
confirmation takes the lower-numbered beam, that a provisional H keeps its
value when confirmed, that a loss together with a confirmation keeps H
confirmed, that a drop beats a confirmation, that a lock takes S after the
results of its cycle, and that a confirmation beats a lock. The unit testbench
that runs them is described in the test plan, section Head frequency unit. Cover points mark
each drop cause, two confirmations in one cycle, a loss with a confirmation,
a beam going alone, and a lock with n = 1 to ``NUM_BEAMS``.

Field choice
------------

The fields were studied in the floating-point receiver on a head of four
tracks, each neighbour at -16 dB, skews within 8 bits, a common offset of
+2 % or -2 % and track rates within 0.1 % of it, so that the bit rates of one
head differ by up to 0.2 %. The design accepts that spread between the beams
of one head, and no wider. The study script is ``dv/model/head_freq.py``
(20,000 bits per point). Its variants are every beam on its own loop
(``single``), the design as specified (``aided``), two changes of the
run-length detector (``same`` and ``same+drop``), and a phasor pull-in in
shots (``phasor``, described below). The runs were:

- ``head_freq.py dv/tests/cases/pr3443_nominal.json --osr 4 --snr 15 --jobs 2``
  with the variants ``single``, ``aided``, ``same`` and ``same+drop``, seeds
  1 to 10, and the same at 26 dB for seeds 1 to 3,
- the same command with ``--variants`` set to ``aided`` and ``phasor`` at 4x,
  15 and 26 dB, seeds 1 to 10, and at 8x, 15 and 26 dB, seeds 1 to 5.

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
each crossing into a unit phasor, sums it over blocks of 2^b strobes and
adds the product of each block sum with the conjugate of the one before.
S is held for a shot of 16 member windows of 256 strobes, and at the end of
the shot it moves once by the angle of the summed products. Three shots
with b = 3, 4 and 4 make H provisional near bit 3,050. The block of 8
strobes in the first shot keeps a 2.5 % offset clear of the half-turn
ambiguity. This scheme is a model result and is not in the RTL.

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

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - field
     - value
     - what was measured
   * - ``window``
     - 131
     - About 0.4 %, twice the spread. An H from the phasor shots lay within
       it on every seed at 26 dB and on 10 of 15 at 15 dB, and on the
       ``make xtalk`` channel 0.10 % to 0.54 % off over 15 to 21 dB. H from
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
