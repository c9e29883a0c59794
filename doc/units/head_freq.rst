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
       limit); a frame is ``FRAME_LEN.frame_beats`` x 16 strobes of the beam
   * - ``TIM_SETTLE.settle_en``
     - 0
     - 1 lets a beam enter ``TRACK`` only on a settled integrator
   * - ``TIM_SETTLE.settle_shift``
     - 6
     - n, the settle test's block of 2^n phase updates (values below 2 act
       as 2)
   * - ``TIM_SETTLE.settle_thr``
     - 32
     - largest change of the integrator over one block, in units of 2^17
       (32 NCO LSB)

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
single-beam pull-in does. S is zero while the set is empty and H is
invalid. A beam in a hold leaves the set with its integrator frozen and is
not counted, and it rejoins when the hold ends.

*Provisional H.* A member's window result that passes that beam's own lock
test (the clean-window streak and the window mean within ``fd_lock_thr``)
locks the shared estimate. H takes the value of S after that result and is
provisional.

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
sync loss, an exit from ``TRACK``, a disable or a flush ends it.

*Confirmed H.* The first confirmation makes H confirmed. If H was invalid,
it takes that beam's integrator (the lower-numbered beam's when two are
confirmed in one cycle). While H is confirmed it steps toward each confirmed
beam's integrator in turn, H += (acc - H) x 2^-k, visiting the beams in
index order and skipping those that are not confirmed. There is no divider.

*Drop.* H is dropped when

- the last confirmed beam stops being confirmed,
- a confirmed beam stops being confirmed while at its window edge,
- H is provisional and an aided beam has been aided for ``aided_limit``
  frames without being confirmed, or
- ``aid_en`` is written 0.

On a drop H becomes invalid, S starts from zero and every confirmation run
ends. Every beam that was not confirmed, or that is at its window edge, is
ordered back to ``PULL_IN``, from ``TRACK`` as well, so its phase lock falls
and its reacquisition span opens. The other beams stay in ``TRACK`` on their
own loops and confirm H again after ``confirm_frames`` further marks. A beam
that is in a hold when it is ordered back returns when its hold ends.

*Running alone.* A beam that has been aided for ``aided_limit`` frames
without being confirmed while H is confirmed returns to ``PULL_IN`` alone.
It is then neither aided nor a member, so a wrong H cannot hold it. It
stops running alone when it is confirmed, when H is dropped or when it is
disabled.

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
     - membership and n follow the beams' states in that cycle; a flushed
       beam leaves the set and rejoins after the flush
   * - an APB write of ``HF_CTRL`` while H is valid
     - the new fields act from the next cycle; ``aid_en`` written 0 drops H
   * - a drop and a confirmation in one cycle
     - the drop wins and ends every confirmation run, the new one included
