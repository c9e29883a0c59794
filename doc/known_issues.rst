Known issues
============

This list holds every test that fails, every target that is missed or not yet measured, every
feature of the first release that is not built, and every weakness found by a review, a probe or
a test. Failing tests stay in the suite and are named with their reason in
``dv/known_failures.txt``, so ``make test`` reports them as known failures and does not count
them as new ones. An open mutant row is listed there as ``mutants/<id>`` in the same way. A known
failure never hides a test that has passed before.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``top/fade_8x_20db``
     - ``top/fade_8x`` at 20 dB and -1 %, with ``+designed_bank=1`` because the pass-through
       bank does not lock at 8x and 20 dB, fails the fade rule with two unerased errors
       about 30 bits apart (bits 6,735 and 6,765). They come after the gain loop leaves lock
       at about bit 6,670 and before off-track is flagged at about bit 6,944, while the fade
       flag is still low. The bit-true replay agrees.
   * - ``top4/xtalk_acq_4x_plus2_15db``
     - A head of four beams at 4x, +2 % and 15 dB with each neighbour at -16 dB and no
       canceller, under the calibration sequencer with the crosstalk settings of the timing
       unit. Frequency lock comes at bits 455 to 828 and ``TRACK`` only at bits 1,253 to
       1,927, so the phase step fails all four beams at bit 904. Beam 0 takes its first
       frame at bit 3,612, and beams 0, 2 and 3 slip inside a frame. Beam 2 enters
       ``TRACK`` at about bit 1,572, falls one bit behind its source at about bit 2,050 and
       three bits by bit 2,435 without leaving ``TRACK``, as a loop locked on a wrong
       frequency would. The bit-true replay agrees.
   * - ``top/lock_loss_step_4x``, ``top/lock_loss_step_8x``
     - A bit-rate step of 1.5 % at bit 6,000 on ``nrc_rdc1`` at 26 dB, with
       ``TIM_TRACK.reacq_level`` 40 and ``SOVA.guard_pre`` 63, leaves 26 unerased errors at
       bits 6,035 to 6,131 at 4x and 5 at bits 6,024 to 6,051 at 8x. The error average
       reaches the level only after the first mistimed bits, and the guard does not reach
       back to them. ``TRACK`` is left 466 and 147 bits after the loss, inside the stated
       span, and the stream realigns at the next mark. The same test on channel seed 11 at
       8x, and the half-bit jumps at 4x and 8x, pass. The bit-true replay agrees.
   * - ``top4/lock_loss_jump4``, ``top4/lock_loss_step4``
     - The same events on beam 1 of ``nrc_rdc4`` with each neighbour at -16 dB, the
       canceller on and the crosstalk lock settings of the timing unit, which leave
       ``reacq_level`` at 0 because no level separates a locked beam from a mistimed one on
       this channel. The half-bit jump leaves 11 unerased errors at bits 22,012 to 22,190
       and ``TRACK`` is left 456 bits after it. The step leaves 5,710 unerased errors at
       bits 22,042 to 33,304, ``TRACK`` is left only 11,312 bits after it, and the stream does
       not realign on the mark grid after the relock. The bit-true replay agrees.
   * - ``top4/xtc_converge``
     - Both loops of every beam from zero taps with each neighbour at -16 dB at 26 dB. The
       inner beams do not hold ``TRACK`` on the uncancelled signal, find no sync mark, and
       the taps that need a phase-locked neighbour stay at zero. The stream, the codes and
       the tap reads agree with the bit-true model. It still fails with the crosstalk lock
       settings of the timing unit, which the test now sets.
   * - ``top4/xtc_calibrate``
     - Calibration with acquisition and a one-point sweep on ``nrc_rdc4`` with the
       cancellers. The post-equalizer taps of beam 0 leave the bit-true model around its
       sweep swap (the bank it already runs, same cutoff code). ``POSTEQ_COEF[4]`` reads
       0xfc91 in cycle 8,503 where the model has 0xfc82, while every read up to cycle 8,431
       agrees. Later LLRs differ by 1 on every beam after its own sweep swap, and 23 of 30
       canceller tap reads by 1 to 3 LSB. Bits and codes agree. Whether the RTL or the model
       departs from the specification is not known.
   * - ``model/test_noise_does_not_enter_track_with_the_crosstalk_settings``
     - With ``ph_lock_thr`` at 170, the largest value the timing unit allows, an unlocked
       loop passes 66.4 % of its errors, so the counter hardly falls. On a 30 dB channel
       whose signal is replaced by noise at bit 9,000, the floating-point loop left
       ``TRACK`` after 566 used crossings and entered it again 274 bits later.


Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - canceller rule for an inactive neighbour, proved
     - Not met. ``xtc_rules_inactive0`` and ``xtc_rules_inactive1`` (a neighbour that is never
       active adds nothing and its taps only follow writes and clears) pass a base case of 24
       steps at T = 3, but ``abc pdr`` did not end within five minutes, so the two tasks are
       left out of ``make formal``. The rule is checked in simulation by the neighbour tests
       of ``dv/unit/xtc`` only.
   * - dropout recovery, 95 % of 200 seeded dropouts within 100 bits with no slip
     - Met: ``make campaign`` recovered 199 of 200 seeded dropouts (99.5 %) at 4x and 197
       of 200 (98.5 %) at 8x (``CAMPAIGN_MODE=8x``) within 100 bits with no slip at 26 dB and
       offsets across +-2 %. The miss at both ratios is seed 1013 (bit 13,491, 3,767 bits,
       -1.99 %, offset code). At 8x seed 1024 also misses twice (bit 7,465, 2,621 bits,
       errors in the span, and bit 38,311, 3,284 bits, offset code, both at -1.13 %).
   * - acquisition, lock and first sync within 3,000 bits from a +-2 % offset
     - Met: ``make acquire`` finds the worst first sync at bit 2,489 over 20 seeds at each of
       +2 % and -2 % on ``nrc_rdc1`` at 4x and 8x and 40 beams on ``nrc_rdc4`` under the
       calibration sequencer, and no beam fails a step. At 20 dB the ``acq20_*`` tests, which
       load a bank designed for the channel, reached phase lock at bits 443 to 716 in 20 runs
       at 4x and 8x and +-2 % (the suite seed of each test and seeds 2 to 5) and took the
       first mark at bit 960 in every run. Copies of their cases at 23 dB gave phase lock
       at bits 430 to 482 in 12 runs (seeds 1 to 3). With the pass-through bank the loop
       does not lock at 8x and 20 dB (see acquisition with the pass-through bank).
   * - 600 MHz on ASAP7 after routing
     - Routed with no router DRC violation and no negative setup or hold slack at WC and BC
       for ``nrc_nco``, ``nrc_timing``, ``nrc_interp``, ``nrc_apb_bridge``, ``nrc_fe_ctrl``,
       ``nrc_apb_receiver``, ``nrc_calseq``, ``nrc_framer``, ``nrc_qmon``, ``nrc_outbuf``,
       ``nrc_viterbi_acs``, ``nrc_posteq`` (TAPS 3), ``nrc_preeq`` and ``nrc_sova_memory``
       (DEPTH 16) (``make pnr``). ``nrc_regbank`` (28,078 cells, 25 % utilization) passes
       on its third layout, +33.2 ps WC setup and +32.2 ps BC hold, on the design with
       ``TIM_TRACK`` and the fade fields of ``SOVA``, before the canceller decode of
       ``nrc_rdc4`` was added. Its second layout (27,720 cells, +145.1 ps) followed the
       registered read of the preset table for the calibration sequencer. Its first layout missed WC setup by 83.6 ps on
       the combinational path from its ``shared_i`` input ports through that read
       multiplexer to its ``shared_o`` output ports. The ``nrc_posteq`` layout is of the
       design before the canceller's error was brought in. The first layout of
       ``nrc_viterbi_acs`` was stopped in detailed routing when the host ran out of memory,
       and the second, at 25 % core utilization, passes. The first layout of ``nrc_outbuf``
       stopped in macro placement because the memory (88 um tall with its halo) did not fit
       a core sized at 40 % utilization, and the second, at 25 %, passes. The reacquisition
       and fade flags in ``nrc_beam`` and the second defect history of the soft-output unit
       are timed by ``make synth`` only.
   * - faded spans, no two unerased errors within 64 bits
     - Missed at one of the conditions the rule names, after two designs of the erasure (a
       reacquisition flag, then a fade flag beside it). Measured with the testbench's fade
       check from the fade's start to 1,000 bits after its end (``make test``). Met by
       ``top/fade_8x``, ``top/fade_4x``, ``top/fade_slow_20db``, ``top/fade_slow_20db_8x``,
       ``top/fade_slow_minus2``, ``top/fade_slow_plus2``, ``top/fade_edge_20db`` and the
       fade cases on further channel seeds (``top/fade_seeds_4x``, ``top/fade_seeds_8x``).
       Missed by ``top/fade_8x_20db`` (8x, 20 dB, two errors 30 bits apart before off-track
       is flagged), see Failing tests.
   * - cell count
     - ``nrc_rdc1`` synthesizes to 253,603 cells (``make synth``), against the plan's estimate
       of about 60,000 per beam. The soft-output path memory (about 68,000 cells) and the LMS
       post-equalizer (about 48,000) dominate, shares measured on an earlier design.
       ``make synth SYN_TOP=nrc_rdc4`` gave 906,680 cells (861,516 in the four beams, 44,452
       in the shared units) and worst slack +196.5 ps at the slow corner, after 77 minutes
       beside running layouts, on the design before the reacquisition and fade flags, the
       no-signal level register, the beam enable reset and the registered preset read. It was
       not rerun on the current design.
   * - crosstalk canceller (later work), inner beam of ``nrc_rdc4`` at BER 1e-3 within 0.5 dB
       of the channel without crosstalk, each neighbour at -16 dB and skews within +-8 bits,
       taps converged from zero within 20,000 bits
     - Missed in the floating-point receiver on each beam's own timing loop with the
       crosstalk lock settings (``make xtalk XTALK_JOBS=3``, about 203,800 counted bits per
       point, T = 5): the inner beam with the canceller crosses 1e-3 at 16.07 dB against
       15.17 dB without crosstalk (+0.90 dB). That crossing is uncertain, because the inner
       beam lost the bit grid for the whole 15 dB point and its BER at 18 to 20 dB is above
       that at 17 dB through slips. Taps converge in 4,000 to 16,000 bits where the grid
       holds. The outer beams do not reach 1e-3 in 15 to 21 dB (best 1.03e-3, beam 3 at
       21 dB). The RTL figure is not measured, because the beams of ``nrc_rdc4`` do not
       hold lock on this channel (``top4/xtc_converge``). The crosstalk-free timing
       diagnostic (``xtalk.py --oracle``) was not rerun.
   * - no slip and no exit from ``TRACK`` under crosstalk, 15 to 21 dB, 2x10^5 bits per
       point, canceller off and on
     - Missed (``make xtalk``): 270 slips and 92 exits from ``TRACK`` over the 42 crosstalk
       points with the settings of the timing unit (entry and exit thresholds 170, ceiling
       63, off-grid threshold 160, ``TRACK`` shifts 6 and 14). Exit settings of 160 with a
       ceiling of 255 gave 45 slips and 61 exits on the 21 points without the canceller,
       against 125 and 46. On the bit-true loop of the inner beam with the reset settings
       the loop left ``TRACK`` 9 times and slipped 12 times in 6x10^4 bits at 21 dB, and
       never reached ``TRACK`` at 15 and 16 dB. These runs predate the entry into ``TRACK``
       at the counter's ceiling, which is not measured on this channel.
   * - erasure of a real loss of lock under crosstalk (no unerased error between the loss
       and the end of the span)
     - Missed on the crosstalk channel. The short average of the LMS error of a locked beam
       reaches 42 (inner beam with the canceller, 16 dB) to 60 (outer beam, 15 dB) in the
       units of ``reacq_level``, while a half-bit phase jump lifts it only to 43 or 44, so
       no level opens a span on a loss of lock without opening spans on a locked beam, and
       the settings leave the test off. Bits between a loss of lock and the slow exit from
       ``TRACK`` then leave unerased (``top4/lock_loss_jump4``, ``top4/lock_loss_step4``).
       On ``nrc_rdc1`` at 26 dB the level works for the half-bit jumps but opens the span
       late after a bit-rate step (``top/lock_loss_step_4x``, ``top/lock_loss_step_8x``).
   * - acquisition of ``nrc_rdc4`` under crosstalk, every beam in ``TRACK`` and at its first
       sync within 3,000 bits from +-2 % at 4x and 8x, 15 and 26 dB
     - Missed at 15 dB (``top4/xtalk_acq_4x_plus2_15db``, ``TRACK`` at bits 1,253 to 1,927,
       beams failed by the sequencer's phase budget). At 15 dB the beams also reach
       ``TRACK`` only at bits 978 to 1,266 without crosstalk. ``top4/xtalk_acq_8x_minus2_26db``
       passes on its suite seed, and fails on channel seeds 2 and 4. The grid of eight cases
       of ``make acquire`` failed on every case with one seed on the design before this
       change, and its 20 seeds were not run.
   * - first-release figures after the lock and span changes
     - ``make acquire``, ``make campaign`` at 4x and 8x and ``make accuracy`` were not rerun
       on the design with the new lock fields and span end. At the reset values the loop is
       unchanged cycle for cycle (the timing unit's stimulus and expected outputs of every
       test came out byte-identical, and every top-level replay agrees), and the span end
       only lengthens erasures, which those figures do not count. The timing-latency and
       fade tests ran in ``make test``.
   * - ``make synth SYN_TOP=nrc_rdc4`` and ``make pnr UNIT=nrc_xtc`` with the canceller
     - Not run. ``nrc_rdc4`` with a canceller in every beam has not been synthesized, so its
       size and slack and the rule that no array over 4,096 bits stays in flops (review row
       XTC-05) are not measured, and the canceller has no layout.

Features not built
------------------

Every feature of the first release is built and runs at the top level. The layouts listed above
are not complete.

The inter-track crosstalk canceller of ``nrc_rdc4`` is specified (interface specification,
section Beam window, and the document *Inter-track crosstalk canceller*) and built into every
beam of ``nrc_rdc4``, with its register decode and the calibration sequencer's ownership of its
enables. Its unit tests check the filter with fixed and with adapting taps, the tap update and
leakage, the pass-through cases, the shared error and the clear by a neighbour swap. The
expected values of the older tests are written in the testbench by the author of the RTL.
The ``model`` tests compare every output in every cycle (z, its defect flag, the tick, the
shared error, the status and every tap) with the bit-true model of the canceller, which is
written from the unit document alone, and they agree on fifteen seeded runs. The model takes
the outputs of the two reference interpolators as its input, and the testbench builds them from ``nrc_interp`` with the
reference path of the unit document, so the interpolator itself is checked only by its own
unit tests and at the top level. The model and the tests cover ``XTC_TAPS`` = 5 only.
Restores under own defect holds, a neighbour leaving, changing mode and rejoining, its lock,
defect flags and swaps, flushes under traffic, own settling holds and tap writes that meet
updates are checked. At the top level the bit-true replay of ``nrc_rdc4`` covers the canceller
through the core model. The RTL figures of the canceller are not measured yet.

Review cases without an RTL test
--------------------------------

Every case of the design review has an RTL test or run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - skew reach of the canceller
     - The reference of strobe n meets the post-equalizer output of strobe n, which carries
       the track about 5 strobes earlier through the centre tap of the post-equalizer. The
       skew field that centres a neighbour's crosstalk is therefore minus the channel skew
       less 5, so the fields -8 to +8 reach neighbours that read the same place 3 bits
       before to 13 bits after the beam, not +-8 bits as review row XTC-02 asks. The
       top-level canceller tests set their fields by that rule. The main delay or the
       reference depth must change to centre the range.
   * - entry into ``TRACK`` under crosstalk
     - The entry threshold of 170 that the crosstalk channel needs at 15 dB passes 66.4 % of
       the errors of an unlocked loop, so the counter hardly falls, and a loop can enter
       ``TRACK`` on noise or on a wrong frequency (``model/test_noise_does_not_enter_track_with_the_crosstalk_settings``, beam 2 of
       ``top4/xtalk_acq_4x_plus2_15db``). At 15 dB a locked loop in ``ACQUIRE`` passes at
       most 71 %, so no allowed threshold separates the two there.
   * - length of a reacquisition span
     - A span ends only when the framer accepts a mark after the loops lock, so it lasts
       about a frame after lock returns (``top/fade_slow_plus2``: lock at bit 13,430, mark
       accepted at about bit 14,450), and a channel whose marks cannot be read keeps it open.
       The plan asked for a span bounded by the miss limit. A span opened by the error level
       while the framer searches or has lost sync lasts a few cycles and opens again while
       the error stays high.
   * - quality monitor input in ``nrc_rdc4``
     - The histogram still takes the post-equalizer's output, as its port is specified,
       while the detector now reads the canceller's output.
   * - ``TRACK`` gains for the crosstalk channel
     - The settings of the timing unit halve the proportional gain in ``TRACK`` (shifts 6
       and 14), which removed slips of the floating-point loop in ``TRACK`` at 15.5 and
       16 dB in 1.2x10^5 bits. The plan keeps the loop's gains, and these are register
       values, not a design change.
   * - frequency lock on noise
     - Lock needs four clean windows in a row, and a clean window has at most 24 used crossings
       per 64 bits. ``top/noise_only`` and ``top/noise_only_8x`` (about 60 crossings per window
       through the testbench's AFE model) never lock or find a sync, and wide-band noise on the
       bit-true chain (63 crossings) gave no clean window in 183. Noise shaped by the
       pre-equalizer of the acquisition tests has about 19 crossings per window, passes the count
       test, and the bit-true chain locked on it after about 780 bits. On noise the frequency
       register stays inside the pull-in range of 3.125 %, and a step out of it restarts the
       pull-in from the nominal period. Noise below the no-signal level is held as silence.
   * - acquisition margin
     - Frequency lock needs four clean 64-bit windows, so it takes at least 256 bits, and phase
       lock follows by 150 to 350 bits. On the bit-true chain (20 dB, +-2 %, 40 runs each) the
       worst phase lock is at bit 744 at 4x and 746 at 8x, against the budget of 820. A replay of
       RTL traces at 8x and 26 dB gave one run of twelve at 839 bits. Minimum run two and 16 dB
       were not measured with this detector.
   * - absolute off-track level
     - The off-track set level is an absolute input-referred level chosen for the model
       channel (a good track reads about 389). A channel of another shape or amplitude needs
       its own ``offtrack_thr``. The dropout test is relative to the smoothed level.
   * - no-signal levels
     - The reset values of ``FE_QUIET`` (levels 128 and 160) are sized on the model channel
       only. A channel of another shape or amplitude needs its own levels, written while the
       beams are disabled.
   * - post-equalizer snapshot period
     - The LMS snapshot is refreshed every 128 cycles, so the dropout detection bound must stay
       below it. Each step of ``dropout_win_shift`` doubles the bound, which limits it to 2 at
       4x and 1 at 8x.
   * - timing of new logic
     - The front end's short amplitude filter does a subtract, a variable shift and an add in
       one cycle (about 1.4 ns estimated), and ``nrc_fe_ctrl`` met 600 MHz in its layout. The
       quality monitor's pattern checker tests both positions of a cycle against the sync mark
       from the registered frame position, so no position step feeds another. ``make synth
       SYN_TOP=nrc_qmon SYN_LIST=rtl/shared/nrc_shared.f`` gives 13,472 cells and a worst slack
       of +246.0 ps at the slow corner, on the histogram read port. On that netlist the worst
       register-to-register path is 799.1 ps, on the 38-bit jitter accumulator, and the worst
       path into the pattern checker's position state is 589.6 ps (723.2 ps before the change).
   * - reset release access
     - An access that starts right after a core reset is executed only once the reset epoch
       has ended on both sides. With ``pclk_i`` 5.4 or more times slower than ``clk_i`` a
       short reset and its epoch can fall between two bus clock edges, and an access in the
       first bus cycle ended with OKAY in 11 to 48 of 56 cases (``apb/release_access_slow_*``,
       ``top/reset_release_slow``, ``top4/reset_release4_slow``). With ``pclk_i`` at 0.3 to 2
       times the core clock period it always ended with PSLVERR, and the first OKAY came 1 to
       13 bus cycles after the release, inside the bound of 6 ``clk_i`` plus 3 ``pclk_i``
       cycles. Firmware must expect PSLVERR in that span and repeat the access.
   * - bit-true replay
     - The top-level testbenches of both builds record the ADC codes, the register writes that
       the register bank executed with their strobes, and ``tready`` of every beam. The
       bit-true model replays them with every beam, the calibration sequencer and the quality
       monitor, and must reproduce every DAC code, defect flag and stream beat exactly. Every
       test in ``dv/top4/tests.txt`` runs the compare, and so does every ``nrc_rdc1`` test
       whose task calls it. A test with a core reset in mid-run is compared from its last
       reset. Register reads (status, counters, calibration and monitor results) are checked
       against the specification, and the quality monitor tests also check ``QM_STATUS``,
       ``QM_JITTER``, the counts and the histogram against the model's monitor after the last
       cycle. The model takes from the trace which writes were refused instead of deciding it.
   * - floating-point receiver frequency detector
     - ``float_rx.py`` still takes frequency-detector residuals between adjacent crossings and
       has no pull-in range, unlike the bit-true timing loop. The accuracy figures are measured
       after lock.
   * - gate-level test on Liberty cell functions
     - Verilator did not finish module inlining in 30 minutes on the 250,000 cell instances of
       the netlist, nor in a further 30 minutes with inlining off. ``make gate`` therefore
       flattens the netlist with Yosys into the cell functions of the ASAP7 Liberty files
       before it runs ``top/read_4x``. The platform Verilog cell models are simulated only by
       the Icarus reset and register check, and Verilator does not model X. ``make
       gate-faults`` shows the check failing on two planted netlist faults, which does not
       measure how many other netlist faults it would miss.
   * - signals tied to x by the synthesis front end
     - The Yosys front end ties a register that only its reset assigns to x, where every
       simulator holds it at its reset value, so no RTL test can see the difference (review
       row DR-32). ``make elab`` fails on such a tie, but only in the two builds, so a unit
       that neither build instantiates is checked by its proofs alone.
   * - reset check from X with running clocks
     - The Icarus check of ``make gate`` runs 16 core clocks during reset. A flip-flop whose
       reset is missing, but whose next value depends only on flip-flops that are reset,
       becomes known within one clock, and the check does not see the missing reset. Only a
       flip-flop that holds its value, such as a register bit, stays unknown and is found.
   * - top-level tests on the netlist
     - The gate-level build of the top testbench leaves out the twin instance and the RTL
       probes, so only tests that check through the ports can run on the netlist, and ``make
       gate`` runs one of them (``top/read_4x``).
   * - sync search gated by phase lock
     - The framer opens a search span only while the timing loop is in TRACK or disabled. If
       phase lock drops while the framer searches or has lost sync, no mark is taken until lock
       returns, and every beam disable waits for lock again before the first frame.
   * - format check of the APB proof harness
     - ``dv/formal/apb_harness/nrc_apb_harness.svh`` is module-body text included by the APB
       proofs. Verible cannot parse it on its own, so ``make lint-format`` names it and skips
       it. Every other file that Verible cannot parse fails the check.
   * - off-track fade at 8x
     - ``top/fade_8x`` (26 dB, -1 %, a fade to 40 % over 2,000 bits that holds for 1,000 bits)
       flags off-track, but ``defect_o`` is high for about 245 bits only. Phase lock is lost at
       bit 6,421 and comes back at bit 9,097, and the reacquisition span now erases bits 6,395
       to 9,094. The two frames in the deepest part, which carried 224 and 155 unerased errors
       before, are erased whole. One of them still starts one bit early with the slip flag,
       and the next is realigned to the grid at its mark.
   * - off-track fade at 4x
     - On ``top/fade_4x`` phase lock holds through the fade, and the gain and offset loops
       lock again about 31 bits after the disable, so the reacquisition span covers only the
       disable. The errors of the faded signal (about 18 dB) while every loop is locked are
       now erased by the fade flag, which the bit-true replay shows rising from about bit
       6,530 on the test's own seed, 340 bits before the first such error on seed 93452.
   * - slow fade at +2 %
     - A slow fade to 40 % at 20 dB and +2 % (edges of 4,000 bits, 9,000 bits long, 4x) now
       meets the fade rule. Phase lock is lost at about bit 7,090 and returns at about bit
       13,430, and the timing loop is still settling then. A sync loss no longer ends the
       reacquisition span, so the framer's loss about 30 bits after lock returns leaves it
       open, and it ends at the realignment on the next mark, about bit 14,450. The bits of
       about one frame after lock returns are therefore erased. The testbench counts 677
       erased bits in the aligned frames and no unerased error from bit 5,000 to 15,000, and
       the bit-true replay agrees. ``TIM_TRACK.reacq_level`` is left at 0, and no test sets
       it yet.
   * - erasure in the fade error check
     - The fade error check counts an erased bit as delivered and never as an error, so it
       cannot fail a design that erases too much, and the specification sets no bound on the
       erasure in a fade. Each run prints its erased count. On the current design the fade
       tests that deliver frames erase 226 to 1,449 bits per run, for example 1,223 bits in
       ``top/fade_4x``, which leaves no unerased error in the span.
   * - fade flag settings
     - The reset values of ``SOVA.fade_rise`` (10) and ``SOVA.fade_level`` (28) were chosen
       on the channel of the top-level cases with PR(3,4,4,3). On that channel at 20 dB the
       mean error magnitude before a fade is about 6.1 LSB at -1 % and about 7.0 LSB at
       +2 %, so the level gate is already open at +2 % and the gain rise alone decides. The
       bit-true model at the register reset values erased no bit at steady SNRs of 15, 16,
       17, 18 and 26 dB (36,000 bits at 4x and 16,000 at 8x each). The baseline stands still
       while the flag is set, so a lasting drop of the level with a low SNR keeps the flag set
       until the next datapath clear. ``nrc_beam_fade`` is timed by ``make synth`` of
       ``nrc_rdc1`` only, not laid out on its own.
   * - level step on channel seed 0
     - ``top/level_step`` passes on its own seed. Run with ``+seed=0`` it fails on this design
       and on the design before the fade flag alike. The run has one hold after the step and
       288 bits erased from bit 8,650, about 350 bits after the gain code settles. The cause
       was not investigated.
   * - slow fade at 20 dB
     - A fade to 40 % over 4,000 bits that holds for 1,000 bits was run at 20 dB and -1 %. At 4x
       phase lock is lost at bit 7,040, 1,500 bits before the off-track flag, and returns at
       bit 13,389. With the fade flag, ``top/fade_slow_20db`` leaves one unerased error from
       bit 5,000 to bit 16,000 (bit 6,266, before the flag rises). The framer loses sync
       inside the span and realigns.
       At 8x the timing loop did not reach frequency lock in the 5,000 bits before the fade
       (seeds 93452 and 1111, and seed 93452 at 0 %), so no frame was delivered and the fade
       was not measured. Those runs used the pass-through bank (see acquisition with the
       pass-through bank). With a bank designed for the channel the loop locks, and
       ``top/fade_slow_20db_8x`` leaves one unerased error at 8x.
   * - acquisition with the pass-through bank
     - Every top-level read except ``acq20_*``, ``fade_slow_20db_8x`` and ``fade_8x_20db``
       runs with the pass-through reset bank and cutoff code 8 (``+designed_bank=1`` loads a
       designed bank instead). At 8x that bank keeps every second ADC sample unfiltered, so the phase
       detector sees the noise of the whole AFE band, whose corner at code 8 is twice the 8x
       bit rate. At 20 dB more than half of the residuals of most pull-in windows then lie
       off the grid, and the frequency detector never finds four clean windows in a row.
       This is why the slow fade at 8x and 20 dB delivered no frame. The ``acquire`` test at
       20 dB and 8x gave no frame in 8,000 bits in 6 runs (seeds 11 to 13, +-2 %). The beam
       model closed through ``afe_loop.run``, with the testbench's one-pole low-pass added,
       gave 33 clean windows of 112 over three seeds, no frequency lock within 3,000 bits in
       10 runs at +-2 %, and none on the seeds of the fade runs (93452 and 1111 at -1 %,
       93452 at 0 %) without the fade. The same bank is also slow at 4x and 20 dB and at 8x
       and 23 dB. There the model reached phase lock at bits 602 to 2,419 and 755 to 2,444
       (10 runs each), and ``acquire`` found its first sync at bit 3,512 (4x, 20 dB, seed
       12, -2 %) and at bit 3,619 (8x, 23 dB, seed 13, +2 %). With the bank that
       ``dv/model/preeq_bank.py`` designs for the channel, the model reached phase lock at
       bits 452 to 815 in 40 runs at 20 and 23 dB, 4x and 8x, +-2 %, and at bits 457 to 489
       on the three fade seeds. No RTL change was made. Firmware must load a bank designed
       for the channel before it enables a beam, as the start-up sequence of the interface
       specification gives. The pass-through bank suits only the nominal SNR.
   * - erased frames in a fade
     - A fade to 40 % erases whole frames rather than leaving a burst of errors. Before the
       fade flag, ``top/fade_8x`` erased two frames of 1,024 bits end to end and 652 bits of
       the frames around them, ``top/fade_4x`` 1,419 bits over four frames, and
       ``top/fade_slow_20db`` six frames end to end. The fade flag widens these spans, and
       the frame counts were not measured again. The ECC cannot rebuild a frame that is
       erased end to end, so such a fade still loses frames, now flagged in band. Before the
       reacquisition erasure the same runs left 383, 8 and 2,200 unerased errors in bursts.
   * - start from distant initial codes
     - ``top/late_signal_init`` starts a beam from ``FE_INIT`` gain 0x64 and offset -5. After the
       restart on the signal the drift test arms at gain lock while the gain code still climbs,
       holds once to its budget (``EVENT.drift_disable``) and the first frame comes at bit 1,631
       against 753 from the reset codes. The hold is bounded as specified, but it costs about
       900 bits of acquisition.
   * - test pattern at minimum run 2
     - At minimum run 2 the test pattern holds 14 bits of runs of two (generator bits 0101010),
       whose amplitude on the model channel (Gaussian response, PW50 2.5 bits) is low enough
       for the dropout detector. In ``top/qmon_pattern_run2`` ``defect_o`` rose for 21 cycles
       in the window, four of the eight checked frames lost 25 bits each to erasure at pattern
       bits 225 to 249, and the window read invalid. The model does the same, so a monitor
       window on the test pattern at minimum run 2 on such a channel can read invalid with no
       defect on the disc.
   * - silent beam in calibration
     - A masked beam that never locks holds steps 2 to 4 to their limits, because a late beam
       is judged only when step 4 ends. The LMS of the other beams then starts at bit 820 of
       the count rather than at their phase lock. No first sync is delayed, because sync
       search does not wait for the LMS.
   * - output queue of the beat packer
     - No test sends a beat while two beats wait in the packer's output queue and one is
       released in the same cycle (the ``2'b11`` arm with two entries). Two beats wait only
       when a full beat is followed within 8 cycles by two short ones (a truncation and a
       clear), and a third beat would have to arrive at the next release. A full beat needs
       16 bits and nothing follows a clear, so no sequence reaching the arm was found, but
       this was not proved and the arm is left uncovered in ``make coverage``.
   * - arms that Verilator does not count
     - Verilator 5.052 never counts an ``if`` arm that ends in a ``return`` inside a function.
       Two such places are excluded from coverage with the tests that reach them (see the
       coverage document). Any new function written that way hides its arms from the report.
