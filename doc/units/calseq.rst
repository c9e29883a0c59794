Calibration sequencer (nrc_calseq)
==================================

The calibration sequencer brings the beams named in ``CAL_CTRL.beam_mask``
from reset state to lock and then picks, for each of them, the pre-equalizer
preset and anti-alias cutoff code that give the lowest jitter. Acquisition
runs on all masked beams in parallel and its steps start in the order gain,
offset, frequency, phase and LMS. An earlier loop keeps running when the next
step starts, and the frequency detector is started together with the gain
loop because summed run lengths do not depend on amplitude or offset. The
sweep that follows works on one beam at a time. Every point is loaded into the
shadow bank and swapped in as one step, and the quality monitor measures it
after a settling time. Every wait has a limit, so a beam that never locks or a
defect during a measurement can only cost time.

While it runs, the sequencer owns the fields that could disturb it, and the
register bank refuses APB writes to them. The preset table
(``nrc_preset_table``) holds eight coefficient sets with a cutoff code each.

Ports
-----

All ports are in the core clock domain. The sequencer has no ``flush_i``.
Register values of the owned fields enter as inputs and leave as effective
values, equal to the inputs whenever the sequencer does not own them. The
effective values go to the beams and the monitor without further registers,
because the waits are counted from them. The shadow writes, swap requests and
monitor start leave the sequencer from registers.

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
   * - ``start_i``, ``abort_i``
     - in
     - logic
     - ``CAL_CTRL.start`` and ``abort``, one-cycle pulses
   * - ``ctrl_i``
     - in
     - ``cal_ctrl_t``
     - ``CAL_CTRL.acquire``, ``sweep`` and ``beam_mask``
   * - ``cfg_i``
     - in
     - ``cal_cfg_t``
     - timeouts, settling time and sweep grid
   * - ``mode_i``
     - in
     - ``osr_mode_e``
     - ``CTRL.mode``, sets the bit length for waits
   * - ``beam_enable_i``, ``beam_enable_o``
     - in, out
     - logic [NUM_BEAMS]
     - ``CTRL.beam_en``, effective beam enables
   * - ``loop_en_i``, ``loop_en_o``
     - in, out
     - ``cal_loop_en_t``, ``cal_loop_en_t [NUM_BEAMS]``
     - ``gain_en``, ``offset_en``, ``timing_en``, ``fd_en``, ``lms_en`` of
       the registers, effective per beam
   * - ``peq_coef_write_i``, ``peq_coef_write_o``
     - in, out
     - ``peq_coef_write_t [NUM_BEAMS]``
     - shadow writes from the register bank, effective
   * - ``peq_swap_i``, ``peq_swap_o``
     - in, out
     - ``peq_swap_t [NUM_BEAMS]``
     - swap requests from the register bank, effective
   * - ``qm_select_i``, ``qm_select_o``
     - in, out
     - logic [2:0]
     - ``QM_CTRL.select``, effective monitor selector
   * - ``qm_start_i``, ``qm_start_o``
     - in, out
     - logic
     - ``QM_CTRL`` clear and start, effective
   * - ``xtc_en_i``, ``xtc_en_o``
     - in, out
     - ``cal_xtc_en_t [NUM_BEAMS]``
     - ``XTC_CTRL.subtract`` and ``adapt`` of every beam, effective
   * - ``xtc_set_o``
     - out
     - logic
     - sets ``XTC_CTRL.subtract`` and ``adapt`` of every beam
   * - ``qm_status_i``, ``qm_jitter_i``
     - in
     - ``qm_status_t``, logic [15:0]
     - quality monitor status and jitter
   * - ``fe_status_i``, ``timing_status_i``, ``frame_status_i``,
       ``peq_status_i``
     - in
     - per beam
     - lock indications, sync state and ``swap_pending``
   * - ``peq_active_coef_i``
     - in
     - ``peq_coef_t [NUM_BEAMS][33]``
     - active bank of every beam, saved for an abort
   * - ``preset_index_o``, ``coef_index_o``
     - out
     - logic [2:0], logic [5:0]
     - preset table read address
   * - ``preset_coef_i``, ``preset_cutoff_i``
     - in
     - ``peq_coef_t``, logic [3:0]
     - preset table read data, registered, one cycle after the address
   * - ``status_o``
     - out
     - ``cal_status_t``
     - ``CAL_STATUS``
   * - ``result_o``
     - out
     - ``cal_result_t [NUM_BEAMS]``
     - ``CAL_RESULT[b]``

Bits and waits
--------------

Waits are counted in channel bits of ``c`` cycles each, with ``c`` = 2 when
``CTRL.mode`` is 4x and 4 when it is 8x. A wait entered in cycle *t* with a
limit of ``T`` bits checks its condition in every cycle from *t* on. It ends
in the first cycle in which the condition holds, and otherwise times out at
the end of cycle *t* + ``c``\ ·\ ``T``. A settling wait has no condition and
ends at the end of cycle *t* + ``c``\ ·\ ``T``. The swap waits are counted in
cycles and time out at the end of cycle *t* + 127.

The acquisition steps share one count instead. It is 0 in the first cycle of
step 1 (cycle *t*\ :sub:`0`) and reads floor((*u* - *t*\ :sub:`0`) / ``c``)
in cycle *u*. Step *k* times out at the end of the first of its cycles in
which the count is at least ``S``\ :sub:`k`, the sum of the limits of steps 1
to *k*. Time that a step leaves unused therefore passes to the steps after it.
A step whose sum has already been reached when it is entered times out in its
first cycle.

Run
---

A run starts in a cycle with ``start_i`` high, ``abort_i`` low and the
sequencer idle. ``beam_mask`` (bits of beams that are not built are dropped),
``acquire`` and ``sweep`` are taken at that edge, every ``CAL_RESULT`` is
cleared, and ``busy`` rises in the next cycle. A start while busy is ignored.
With ``acquire`` set the run begins with acquisition, then the sweep follows
if ``sweep`` is set. With neither set the run ends at once. With an empty
mask every step ends in its first cycle.

Acquisition
~~~~~~~~~~~

The masked beams are first held in flush for 4 cycles with every loop
disabled, so all of them start from their reset codes, ``PULL_IN`` and the
initial post-equalizer taps. ``CAL_STATUS.step`` already reads 1 in the flush.
Then the steps follow. A beam is active while it
is masked and has not failed.

.. list-table::
   :header-rows: 1

   * - step (``CAL_STATUS.step``)
     - loops enabled on masked beams
     - lock indication
     - limit (reset default)
   * - 1 gain
     - ``gain_en``, ``timing_en``, ``fd_en``
     - ``fe_status.gain_lock``
     - ``CAL_TMO_GAIN[15:0]`` (192 bits)
   * - 2 offset
     - as above and ``offset_en``
     - ``fe_status.offset_lock``
     - ``CAL_TMO_GAIN[31:16]`` (128 bits)
   * - 3 frequency
     - as above
     - ``timing_status.freq_lock``
     - ``CAL_TMO_TIMING[15:0]`` (320 bits)
   * - 4 phase
     - as above
     - ``timing_status.phase_lock``
     - ``CAL_TMO_TIMING[31:16]`` (180 bits)
   * - 5 LMS
     - as above and ``lms_en``
     - ``frame_status.state`` is ``SYNC_LOCKED``
     - ``CAL_TMO_LMS[15:0]`` (2,180 bits)

Each beam keeps the highest step it has passed, which is 0 at the start of a
run. In every cycle of step *s*, a beam passes every step up to the highest
step *j* <= *s* whose lock indication is high in that cycle. Phase lock in
step 4 therefore also passes a frequency step that ran out of time, while the
lock indication of a step that has not started yet does not count. The step
ends in the first cycle in which every active beam has passed it. When the
step times out first, the next step starts. Only the timeouts of steps 4 and 5
fail beams, and every active beam that has not passed the step at that
timeout is marked failed with the first step it has not passed. A beam that is
late in an earlier step is not failed there, because it can still reach phase
lock before step 4 ends. Failed beams keep the loop enables of the steps, but
they no longer hold up a step and they are not swept.

At the defaults a beam must therefore reach phase lock by bit 820 of the
count, the acquisition budget for a first sync within 3,000 bits at 2,048-bit
frames from a ±2% frequency offset. The limits of steps 1 to 3 only decide
when the next loop is enabled and how long a step can hold up the others. The
limits add up because the loops do not wait for their steps. The timing loop
starts to acquire phase as soon as its frequency detector locks, often while
the gain step still runs, and it needs at least 31 crossings inside
``ph_lock_thr`` after that, 100 bits or more at minimum run 3. Counted from
the start of the phase step alone, 180 bits was sometimes too short on the ±2%
cases, although the earlier steps had left most of their limits unused. The
front end tests its lock on single tracker readings, so
``FE_CTRL.lock_window`` must be wider than their spread on a settled loop. At
the default of 24 the gain and centre errors of a settled loop stay inside the
window, while at 8 the centre error left it at about half of the updates and
the offset step could run out of time. The timing loop leaves ``PULL_IN`` and
acquires phase on its own, so the frequency and phase steps often end at once.
The LMS step lasts until the framer has found its first sync, because sync
search starts at phase lock and is not held up by the LMS. Its default limit
covers the first frame of 2,048 bits and the mark, so the five limits sum to
3,000 bits and the LMS step ends by bit 3,000 of the count.

Acquisition with head frequency aiding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer does not turn aiding on. Firmware sets ``HF_CTRL.aid_en``
before it starts a run when it wants the run aided, and the write is refused
while the sequencer is busy (see Ownership). With aiding on, the frequency and
phase steps work on the shared estimate and the provisional head frequency H.
The limits and their sum are unchanged. Aiding is left to firmware because the
shared pull-in as built locks off frequency under crosstalk, so an aided cold
start fails the phase step where the same run without aiding passes (see the
known issues).

The flush puts every masked beam in ``PULL_IN``. A masked beam that was
confirmed before the run stops being confirmed in the flush, so a head
frequency kept by masked beams alone is dropped there. From step 1 every masked
beam that is in ``PULL_IN`` and not held is a member of the shared pull-in
set, and its integrator follows the shared estimate S. S is moved by the
phasor shots of the head frequency unit (*Head frequency*, section Phasor
pull-in). A shot ends when the unit has counted ``HF_PULL.shot_results``
windows of 2^w strobes (w = ``win_shift``) for every member, so its length does
not depend on the number of members, and the move of the last of
``HF_PULL.shots`` shots makes S the provisional H. Every member then loads H
and enters ``ACQUIRE`` in the same cycle, so step 3 ends for all members
together. The run-length lock test plays no part. The 640 bits of steps 1 to
3 are the budget of the shots. At the reset value of ``HF_PULL`` the shots end
by bit 490 of the count at 4x and by bit 450 at 8x, with one to four members,
and the ``aided_cal`` runs of ``nrc_rdc4`` without the settle test reached phase
lock by bits 573 to 702. With the settle test at its setting for acquisition
(below), the four-beam runs miss bit 820 (see the known issues). A beam that is held when
H becomes provisional leaves ``PULL_IN`` from H when its hold ends, which step 4
covers.

In step 4 every beam acquires phase from H, with its integrator kept within
``HF_CTRL.window`` of H. The window is wider than the spread of bit rates
between the tracks of one head, so the loop starts within that spread of its
own rate and crosstalk cannot walk it further. The lock counter needs its 31
crossings inside ``ph_lock_thr`` as before. With ``TIM_SETTLE.settle_en`` set,
``TRACK`` is also held back until the integrator has moved by no more than
``settle_thr`` over the last 2^n phase updates in ``ACQUIRE``, a test made at
every quarter of them. The setting for acquisition is ``settle_shift`` 6 and
``settle_thr`` 64 (16,384 NCO LSB per 64 updates, ``TIM_SETTLE`` =
0x0000_4061). A span of 64 updates is about twice the crossings of the lock
counter, so the phase step needs about 200 bits more at minimum run 3. Phase
lock must still be reached by bit 820 of the count, with aiding and without
it. A beam that leaves ``PULL_IN`` a few tenths of a percent off frequency
enters ``TRACK`` within 16 updates of the end of the first span of 64 updates
in which its integrator stayed within the threshold.

The provisional H holds every beam through the LMS step and the first frames.
A beam is confirmed only ``HF_CTRL.confirm_frames`` marks after its first
sync, which at the reset values is after bit 3,000 of the count, so the run
ends on the provisional H. ``HF_CTRL.aided_limit`` (16 frames at reset) must
therefore be longer than a run, or the provisional H is dropped and the beams
return to shared pull-in. These budgets follow from the rules above. The
aided cold start under crosstalk was measured by the ``hf_cold`` tests of
``nrc_rdc4`` and fails (see the known issues).

Sweep
~~~~~

The grid is set by ``CAL_SWEEP``. A point is a preset *p* and a cutoff code
*c*, numbered ``16*p + c``. When ``cutoff_mask`` is not zero the points are
every *p* with ``preset_mask[p]`` set combined with every *c* with
``cutoff_mask[c]`` set. When ``cutoff_mask`` is zero there is one point per
masked preset, with the preset's own cutoff code. Beams are swept in index
order and points in increasing number. The sequencer steps through beams and
point numbers at one per cycle. Because the table answers a cycle after the
address, ``preset_index_o`` gives the preset of the point scanned in the next
cycle during the beam scan, the point scan and the next-point state, so the
preset's own cutoff code is on ``preset_cutoff_i`` when its point is judged.

For every point of beam *b*, with ``QM_CTRL.select`` replaced by *b*:

1. Wait until ``swap_pending`` of beam *b* is low (swap wait).
2. Write coefficients 0 to 32 of preset *p* into the shadow bank of beam *b*,
   one per cycle, and request a swap with cutoff code *c* in the next cycle.
3. Wait until ``swap_pending`` is low, starting in the cycle after the request
   reaches the beam (swap wait).
4. Wait ``CAL_SETTLE`` bits (512 by default).
5. Start the quality monitor, and wait for ``done`` from the cycle after the
   start reaches the monitor, under the limit ``CAL_TMO_LMS[31:16]`` (16,384
   bits).

A measurement is valid when ``done`` arrives with ``invalid`` low. An invalid
measurement or a timeout is retried from step 4 while fewer than
``CAL_SWEEP.retries`` retries (2 by default) have been made for the point.
After that the point has no result. A valid jitter replaces the best point
only when it is strictly smaller, so of two equal jitters the point with the
lower number is kept.

After the last point, the best point is applied through steps 1 to 3 and
``CAL_RESULT[b]`` is written with ``valid`` set, the preset, the cutoff code
and the jitter of that point. When no point was valid, beam *b* is marked
failed with step 6 and the banks keep the last point swept. A swap wait that
times out marks beam *b* failed with step 6 and ends its sweep.

End of a run
~~~~~~~~~~~~

A run ends when the beam scan (see Cycle timing) reaches index
``NUM_BEAMS``. In the next cycle ``busy`` falls, ``done`` rises and ``fail``
shows whether any beam failed. Every owned field returns to its register
value in the same cycle. The loops of a beam then run with the register
enables, so firmware should leave the loop enables set (their reset values) to
keep the lock. ``CTRL.beam_en`` resets to 0, and a run can start with no beam
enabled, because the sequencer enables every masked beam while it is busy. The
effective enable of a masked beam whose bit is clear falls with ``busy``, and
the beam is flushed from the next cycle. It loses its locks, its loop state
and its stream, and keeps the bank and cutoff code that the sweep applied and
its ``CAL_RESULT``. Firmware that wants the beams to run on sets their
``beam_en`` bits before the start. The monitor selector also returns to
``QM_CTRL.select``, which restarts the monitor when the value differs.

Cycle timing
~~~~~~~~~~~~

The sequencer is one state machine, and the beams see its effective outputs in
the cycle it is in. Each state below lasts the cycles given, and the next
state starts in the following cycle. A wait state follows Bits and waits, and
every wait restarts its counts when it is entered.

.. list-table::
   :header-rows: 1

   * - state
     - cycles and outcome
   * - start
     - a start in cycle *t* makes ``busy`` and ``step`` show from *t* + 1
   * - flush
     - 4 cycles, *t* + 1 to *t* + 4, with acquisition
   * - acquisition step
     - a wait, the first step entered in *t* + 5. Each step ends in its own
       cycle and a beam that fails shows in ``CAL_STATUS`` and ``CAL_RESULT``
       from the next cycle
   * - beam scan at index *i*
     - 1 cycle. It is entered at *i* = 0 after the LMS step, or at the start
       without acquisition, and at *i* = ``NUM_BEAMS`` when ``sweep`` is not
       set. An active beam goes on to the point scan at number 0, any other
       index to *i* + 1, and ``NUM_BEAMS`` ends the run
   * - point scan at number *m*
     - 1 cycle. A point goes on to the first swap wait with no retries made,
       number 127 to the apply, any other number to *m* + 1
   * - swap wait
     - a cycle wait for ``swap_pending`` low
   * - load
     - 34 cycles. The address of coefficient *k* is on ``coef_index_o`` in
       cycle *k*, its data arrives in cycle *k* + 1, and the write is on
       ``peq_coef_write_o`` in cycle *k* + 2. The first cycle issues no write
   * - swap
     - 1 cycle. The request is on ``peq_swap_o`` in the next cycle, which is a
       1-cycle hold, and the second swap wait starts after the hold
   * - settling
     - ``c``\ ·\ ``CAL_SETTLE`` + 1 cycles
   * - monitor start
     - 1 cycle. The start is on ``qm_start_o`` in the next cycle, a 1-cycle
       hold, and the measurement wait starts after the hold
   * - measurement wait
     - a bit wait for ``done``. The jitter is ``qm_jitter_i`` in the first
       cycle with ``done``. A retry goes to the settling wait, and anything
       else to the next-point state
   * - next point
     - 1 cycle, to the apply after number 127, otherwise to the point scan at
       *m* + 1
   * - apply
     - 1 cycle, to the first swap wait with the best point, or, with no valid
       point, to the beam scan at *i* + 1 with the beam failed
   * - end of the apply
     - the second swap wait of the best point ends in cycle *u*.
       ``CAL_RESULT[b]`` shows the result from *u* + 1, when the beam scan is
       at *i* + 1

A swap wait that times out in cycle *u* fails the beam from *u* + 1 and goes to
the beam scan at *i* + 1. In a run with ``sweep`` set, ``step`` reads 6 from
the first beam scan cycle to the end of the run. A run without ``sweep`` never
reads 6, because its one beam scan cycle keeps the step before it. That is 5
after acquisition and 0 in a run with neither ``acquire`` nor ``sweep``.
``qm_select_o`` is the beam scan index whenever ``step`` is 6 and the index is
below ``NUM_BEAMS``, and ``QM_CTRL.select`` otherwise, so it also passes over
unmasked beams. With an empty mask, acquisition and no sweep, a run started
in *t* is busy from *t* + 1 to *t* + 10, and a sweep adds ``NUM_BEAMS``
cycles of the beam scan. A run without acquisition and sweep is busy in
*t* + 1 only.

Ownership
---------

From the cycle after a start until the cycle in which ``busy`` falls, the
sequencer drives these effective values.

.. list-table::
   :header-rows: 1

   * - field
     - effective value while busy
   * - beam enable of a masked beam
     - 0 in the flush, 1 afterwards
   * - loop enables of a masked beam
     - as in the acquisition table, all 1 during the sweep and in a run
       without acquisition
   * - shadow writes and swap requests of every beam
     - those of the sequencer only
   * - monitor selector
     - the beam being swept, otherwise ``QM_CTRL.select``
   * - monitor start
     - the sequencer's only
   * - canceller subtraction and adaptation of every beam (``nrc_rdc4``)
     - 0
   * - ``HF_CTRL`` (``nrc_rdc4``)
     - register value, which cannot change
   * - ``CTRL.mode``, the preset table, unmasked beam enables and loop enables
     - register values, which cannot change

The cancellers of ``nrc_rdc4`` are off for the whole run, so that no beam
learns the crosstalk of a neighbour's sweep point. ``xtc_set_o`` is high in
the last busy cycle of a run that ends with ``done`` set, and in no other
cycle. The register bank then sets ``XTC_CTRL.subtract`` and ``adapt`` of every
beam at the end of that cycle, so both are 1 from the first cycle in which
``busy`` is low. A run that is aborted, with or without a restore, sets
nothing, and the enables return to their register values. Every write of
``XTC_CTRL`` is refused while ``busy`` is set, so the set never meets a write.
``XTC_SKEW`` and the taps are not owned.

``HF_CTRL`` is owned like the other registers below, and an APB write of it
while ``busy`` is set is refused, so firmware cannot turn aiding on or off in
the middle of a run. ``nrc_rdc1`` has no ``HF_CTRL``.

The register bank refuses (PSLVERR, nothing changes) every write to a register
that contains an owned field while ``CAL_STATUS.busy`` is set: ``CTRL``,
``FE_CTRL``, ``TIM_CTRL``, ``LMS``, ``PEQ_SWAP`` and ``PEQ_SHADOW[k]`` of every
beam, ``QM_CTRL``, the preset table, and the sequencer's own settings
``CAL_TMO_GAIN``, ``CAL_TMO_TIMING``, ``CAL_TMO_LMS``, ``CAL_SETTLE`` and
``CAL_SWEEP``, which are read live, and in ``nrc_rdc4`` ``XTC_CTRL`` of every
beam and ``HF_CTRL``. A write of ``CAL_CTRL`` while busy is
accepted, but it changes nothing except through its abort bit. A beam
therefore cannot be disabled and the mode cannot change in the middle of a
run.

Abort
-----

A write of ``CAL_CTRL`` with the abort bit set raises ``abort_i`` and is
always accepted. Firmware that aborts expects the beams as they were before the
run, so the sequencer gives back the owned fields and, for the beam under
sweep, the active bank and cutoff code.

When the sweep of beam *b* reaches its first load, in the cycle in which the
sequencer leaves the first swap wait, it saves ``peq_active_coef_i[b]`` and the
cutoff code of ``peq_status_i[b]``. Swaps are owned, so these are the active
bank and code from before the run. A restore flag is set at the end of every
cycle in the swap state of beam *b* without an abort, so it marks that a sweep
swap has reached the beam. It is cleared when the beam scan moves on and at a
start.

Let the abort come in cycle *t* while the sequencer is busy and not restoring.

* Without a restore, which is when the flag is clear or the sequencer moves to
  the beam scan in *t* + 1 (the sweep of beam *b* ends in *t*), the sequencer
  is idle from *t* + 1. ``busy`` and ``done`` are low and ``fail`` is set.
* With the flag set and the sweep of beam *b* not ending in *t*, the sequencer
  restores the beam. From *t* + 1 it runs the swap wait, load, swap and
  second swap wait of Cycle timing as for a point, with the saved coefficients
  in place of the preset and the saved cutoff code in place of *c*. ``busy``
  stays high, ``step`` reads 6, ``done`` is low and ``fail`` is set from
  *t* + 1. In the cycle after the second swap wait ends, ``busy`` falls.
  A swap wait of the restore that times out ends it in the same way, in the
  next cycle, with the banks as they are.

In both cases a shadow write, swap request or monitor start issued in *t*,
which would be on the outputs in *t* + 1, is dropped, and no monitor start is
issued later. Every owned field keeps the values of the sweep while the
sequencer restores and takes its register value from the cycle in which
``busy`` is low. An abort during the restore has no effect.

After a restore, the active bank of beam *b* holds the saved coefficients, its
cutoff code is the saved code, and its shadow bank holds the bank that was
active before the restoring swap, because a swap exchanges the banks. The
restore is one more swap, so ``STATUS.active bank`` differs from its value
before the run when the sweep had made an even number of swaps. Without a
restore the banks and code are left as they are, and a partly loaded shadow
bank can be read through ``PEQ_SHADOW``. An abort never leaves a half-written
bank active, because a swap comes only after the last coefficient. Beams whose
sweep had ended keep their result, and their banks and code hold the point
applied to them. Acquisition issues no swaps and leaves nothing to restore. An
abort while idle has no effect, and an abort together with a start starts
nothing.

Special cases
-------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - ``CTRL.mode`` written before the run without a swap
     - the first sweep swap applies it, the beam flushes and re-acquires
       during the settling wait and its first measurements are likely invalid
       or late. Firmware should swap after a mode change.
   * - defect during a measurement
     - the window is invalid and the point is retried after a new settling
       wait
   * - beam that never locks
     - each step ends at its limit, and the beam is marked failed with step 1
       when step 4 ends and is not swept
   * - beam that loses lock during the sweep
     - measurements time out or are invalid, the points are retried, and the
       beam fails when no point is valid
   * - core reset
     - the sequencer and its results return to reset

Registers
---------

.. list-table::
   :header-rows: 1

   * - register
     - field
     - meaning
   * - ``CAL_STATUS``
     - [0] busy, [1] done, [2] fail, [6:4] step, [15:8] failed beams
     - ``done`` and ``fail`` are cleared by a start. ``step`` reads 0 when
       idle
   * - ``CAL_RESULT[b]``
     - [2:0] preset, [3] valid, [6:4] failed step, [11:8] cutoff code,
       [31:16] jitter
     - failed step is 0, the first acquisition step the beam had not passed
       (1 to 5), or 6 for the sweep

Reset values: ``CAL_STATUS`` 0x0000_0000 (idle, not done, no failure, step
0), every ``CAL_RESULT[b]`` 0x0000_0000 (no result, no failed step),
``CAL_TMO_GAIN`` 0x0080_00C0, ``CAL_TMO_TIMING`` 0x00B4_0140,
``CAL_TMO_LMS`` 0x4000_0884, ``CAL_SETTLE`` 0x0000_0200, ``CAL_SWEEP``
0x0200_0001 (preset 0 at its own cutoff, two retries), ``CAL_CTRL``
0x0000_0000. Every preset resets to coefficient 0 = 0x100, the others 0 and
cutoff code 8, the reset contents of a pre-equalizer bank.

Preset table
------------

``nrc_preset_table`` holds 8 x 33 coefficients of 10 bits and 8 cutoff codes
of 4 bits in flops (2,672 bits). The register bank reads and writes it through
one port addressed by preset and word, where words 0 to 32 are coefficients
and word 36 (offset 0x90) is the cutoff code, and the sequencer reads it
through a second port. Writes take effect at the end of the cycle. The register
port reads combinationally, and the sequencer port is registered, because its
address and data both cross to other units.

Assertions
----------

The RTL checks that owned outputs equal the register values while idle, that
at most one shadow write or swap request is issued per cycle, that no shadow
write is issued while ``swap_pending`` is high, that no monitor start is
issued while a swap is pending, that every wait ends within its limit, that
``busy`` and ``done`` are never set together, that a restore runs only in
the sweep after a sweep swap, and that the canceller set comes only in the
last cycle of a run that was not aborted.

Test plan
---------

The unit testbench (``dv/unit/calseq``) models the beams' lock indications,
the pre-equalizer banks and the quality monitor, and takes the expected
choice from a reference of the sweep written from this page. The ownership
refusals are tested in the APB testbench (``owned`` tests). In every test a
monitor drives random canceller enables and checks in every cycle that
``xtc_en_o`` is 0 while busy and the register value otherwise, and that
``xtc_set_o`` is high exactly in the last busy cycle of each run that ends
with ``done``.

.. list-table::
   :header-rows: 1

   * - test
     - check
   * - ``acquire``
     - enable order, a beam that never reaches phase lock fails with step 4,
       the step length at its limit, owned fields after the run, exactly one
       canceller set
   * - ``late_lock``
     - a beam that reaches frequency lock after step 3 and phase lock within
       step 4 passes, and a beam that never locks fails with step 1 when step 4
       ends, not before
   * - ``step_readout``
     - ``step`` in every busy cycle of runs with an empty mask, and no step 6
       in an acquisition without sweep
   * - ``sweep_presets``, ``sweep_grid``
     - chosen preset, cutoff code and jitter, the tie rule, retries after
       invalid windows and timeouts, the applied bank
   * - ``no_valid_point``
     - a beam whose measurements never finish fails with step 6
   * - ``abort``
     - abort during a load returns every owned field and issues no further
       write or canceller set
   * - ``abort_restore``
     - abort in mid-sweep after the first swap restores the saved bank and
       cutoff code with the timing of a point, and an abort during the restore
       has no effect
   * - ``mode_8x``
     - waits of four cycles per bit, and a beam without gain lock passes the
       gain step through its offset lock
   * - ``with_monitor``
     - a sweep against the real monitor on synthetic phase errors, with one
       defect and its retry
   * - ``reset_traffic``
     - a core reset in the middle of a sweep
   * - ``swap_timeout``
     - a sweep swap of beam 0 still pending after the limit fails the beam with step 6
       exactly 129 cycles after the request, and beam 1 is then swept as usual
   * - ``restore_timeout``
     - the swap of a restore still pending after the limit ends the run 129 cycles after
       the request, with ``fail`` set and no further write or swap

