Known issues
============

This list holds every test that fails, every target with what was measured for it and, where it
is missed or not yet measured, why, every feature that is not built, and every weakness found by
a review, a probe or a test. Failing tests stay in the suite and are named with their reason in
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
   * - ``top4/xtalk_acq_4x_plus2_15db``
     - A head of four beams at 4x, +2 % and 15 dB with each neighbour at -16 dB and no
       canceller, under the calibration sequencer with the crosstalk settings of the
       testbench (both thresholds 160, ceiling 127, ``fd_grid_thr`` 144, ``TRACK`` shifts 6
       and 14, ``fd_win_shift`` at its reset value 6). Frequency lock comes at bits 455 to
       828 and ``TRACK`` at bits 1,627 to 2,935 on beams 0 to 2 and never on beam 3, so the
       phase step fails all four beams at bit 904. The first frames of beams 0 and 1 come at
       bits 3,612 and 3,664, and beams 1 and 2 carry 167 of 936 and 1,249 of 2,694 bit
       errors. With ``fd_win_shift`` 7 the sequencer fails all four beams at bit 857 in
       ``top4/xtalk_acq_8x_minus2_26db`` as well, which passes with 6, so the testbench
       leaves it at 6. The bit-true replay agrees. The test now runs without aiding
       (``+hf_aid=0 +settle_en=0``) and fails in the same way.
   * - ``top4/acq_cal_phase_8x_seed286``
     - Acquisition alone under the calibration sequencer on all four beams at 8x and 26 dB,
       reset bank, ``FRAME_LEN`` 128, every track at +1.14 % with random phase, AFE latency 16,
       seed 286. Every beam must be in phase lock by bit 820 of the count, and ``CAL_STATUS``
       must end done with no failed beam. The frequency step ends at bit 344 of the count, as
       in most passing runs, but beam 2 is first seen in phase lock at bit 830 (the poll before
       at bit 816). The sequencer fails it at the phase step, and the run ends with
       ``CAL_STATUS`` 0x406 and ``CAL_RESULT[2]`` 0x40. The bit-true replay agrees, and its
       trace (an offset code biased by the data) is given under acquisition margin.
   * - ``top4/acq_cal_phase_8x_uniform_seed147``
     - The stimulus of ``top4/acq_cal_phase_8x_seed286`` on seed 147 with run lengths drawn
       uniformly from 3 to 9 bits (``+runs=uniform``), with the same expected result. The
       frequency step ends at bit 344 of the count, and beam 0 is first seen in phase lock at
       bit 1,134 (the poll before at bit 1,120). The run ends with ``CAL_STATUS`` 0x106 and
       ``CAL_RESULT[0]`` 0x40 (beam 0 failed at the phase step). The bit-true replay agrees.
       The trace of the bit-true replay (a wrapped residual in the locking window and an
       offset code biased by the data) is given under acquisition margin.
   * - ``top4/acq_cal_phase_8x_seed185``
     - The stimulus of ``top4/acq_cal_phase_8x_seed286`` on seed 185 with AFE latency 15, with
       the same expected result. The frequency step ends at bit 344 of the count, and beam 3
       is first seen in phase lock at bit 830 (the poll before at bit 816). The run ends with
       ``CAL_STATUS`` 0x806 and ``CAL_RESULT[3]`` 0x40. The bit-true replay agrees. Beam 3
       reads the track of beam 2 of seed 286 (track seed 488, each track taking the seed plus
       101 times its beam), and its trace is the same, given under acquisition margin.
   * - ``top4/acq_cal_phase_8x_uniform_seed46``
     - The stimulus of ``top4/acq_cal_phase_8x_uniform_seed147`` on seed 46 with AFE latency
       11, with the same expected result. The frequency step ends at bit 276 of the count,
       the earliest seen, and beam 1 is first seen in phase lock at bit 1,026 (the poll before
       at bit 1,012). The run ends with ``CAL_STATUS`` 0x206 and ``CAL_RESULT[1]`` 0x40. The
       bit-true replay agrees. Beam 1 reads the track of beam 0 of uniform seed 147 (track seed
       147). ``ACQUIRE`` starts 0.68 % off, the loop slips once, and it enters ``TRACK`` 774
       bits after ``ACQUIRE`` (see acquisition margin).
   * - ``top4/xtc_converge``
     - Both loops of every beam from zero taps with each neighbour at -16 dB at 26 dB, with the
       crosstalk settings of the testbench. The taps converge, but beam 3 slips 14 times, and 4
       of its frames and 2 of beam 1 do not match their source. The stream, the codes and the
       tap reads agree with the bit-true model. In the bit-true replay of the run, beam 3 leaves
       ``PULL_IN`` 0.31 % off, drifts to 1.6 % under the acquisition gains, enters ``TRACK`` at
       bit 1,809 while 0.61 % off and slips 52 times before it settles at bit 10,924. Beam 1
       leaves ``TRACK`` once on frequency at bit 4,151 and slips twice. The cause is the
       acquisition under crosstalk, which the timing loop sees uncancelled on every beam, and
       not the canceller or the track outside the band. None of the changes of the timing
       settings that were tried removed the slips on every beam (*NCO, interpolator and timing
       loop*, section Lock under crosstalk), so the settings stay as they are. On the present
       tree the timing loop assertion ``a_wait_below_entry`` of beam 3 stops the run near cycle
       39,000.
   * - ``model/test_window_result_follows_the_offset_under_crosstalk``
     - At 15 dB with each neighbour at -16 dB and the NCO of beam 1 held 1 % fast and 1 %
       slow, the window mean of the run-length detector should follow 60 % to 140 % of the
       track's drift per strobe, as it does without crosstalk at 26 dB. It follows -3 % and
       +31 %, because the residuals of the jittered crossings wrap at half a period.
   * - ``model/test_pull_in_reset_values_bring_h_within_the_window_by_bit_800``
     - Four beams at 4x and 21 dB, each neighbour at -16 dB, with the shots at the reset value
       of ``HF_PULL`` and the move limited to the pull-in range. H must lie within the window
       of every beam's rate by bit 800. It becomes provisional in time, but in floating point
       about 1.8 % to 1.95 % off, and the fixed-point form after it is not reached. The test passed with windows of 256 strobes per member, which end the
       shots too late for the calibration budget. The shorter windows give each shot half the
       blocks, and the study of the document *Head frequency*, section Field choice, gives the
       seeds that they lose under crosstalk.
   * - ``model/test_shared_pull_in_ends_within_the_window_under_crosstalk``
     - Four beams at 4x and 15 dB, each neighbour at -16 dB, a +2 % head and aiding on with
       the specified shared pull-in. The provisional H should lie within the window (about
       0.4 %) of every beam's rate, but it locks 0.0268 to 0.0333 sample per bit (about
       0.7 % to 0.85 %) away. The phasor pull-in in shots, which the unit now uses (document
       *Head frequency*, section Phasor pull-in), brings H within the window at 21 dB in the
       floating-point receiver at the reset value of ``HF_PULL``
       (``model/test_phasor_shots_bring_h_within_the_window``).
   * - six other ``top4/xtalk_acq_*`` cases
     - The tests run without head frequency aiding (``+hf_aid=0 +settle_en=0``), as the
       sequencer no longer turns it on. Before the head frequency was merged seven of the
       eight cases passed. On this tree ``4x_minus2_15db``, ``4x_plus2_26db``,
       ``8x_minus2_15db`` and ``8x_plus2_15db`` fail the phase step of the sequencer on three
       or four beams, ``4x_minus2_26db`` on beams 2 and 3 (beam 3 never in ``TRACK``), and
       ``8x_plus2_26db`` fails beams 0 and 1 and leaves 360 to 1,253 bit errors on three
       beams. Only ``xtalk_acq_8x_minus2_26db`` passes. The cause of the change, whether the
       split timing loop with aiding off, the channel model's per-track rates and defects or
       the settings, has not been found. ``dv/known_failures.txt`` gives the errors of each.
   * - ``top4/hf_cold_4x_15db``, ``top4/hf_cold_4x_26db``, ``top4/hf_cold_8x_15db``,
       ``top4/hf_cold_8x_26db``
     - Cold start of the crosstalk head under the calibration sequencer with aiding and the
       settle test, which must bring every beam to ``TRACK`` and its first sync by bit 3,000
       with the sequencer done. With the phasor pull-in at the reset value of ``HF_PULL``,
       ``hf_cold_4x_26db`` (-2 %) makes H provisional at bit 496 and ``hf_cold_8x_26db``
       (+2 %) at bit 425, within 11,542 and 8,162 NCO LSB of every track (window 33,536).
       Under crosstalk with the settle test some beams still reach ``TRACK`` late (bits
       1,190 and 1,633 for beams 1 and 2 at 4x, 1,259 and 1,260 for beams 0 and 2 at 8x),
       and the sequencer fails them at the phase step (``CAL_RESULT`` 0x40). Beam 2 of the
       8x case sends its first frame at bit 3,092. The bit-true replay and the register reads
       agree with the RTL in both. At 15 dB, run on 0ec253f, H
       becomes provisional 202,990 NCO LSB below zero at 4x (+2 %), more than the window
       from the tracks of beams 0 and 2, and at the lower edge of the pull-in range at 8x
       (-2 %, -262,144 against tracks at +165,086 to +179,939), so no beam reaches
       ``TRACK`` at 4x and the sequencer fails all four beams in both (see a wrong first
       shot of the phasor pull-in).
   * - ``top4/aided_cal_4x_four_settle``, ``top4/aided_cal_8x_four_settle``
     - Aided acquisition of four beams under the calibration sequencer at 26 dB without
       crosstalk, with a designed bank, ``HF_PULL`` at reset and ``TIM_SETTLE`` 0x0000_4061,
       the setting for acquisition. Phase lock must come by bit 820 of the count. H becomes
       provisional and step 4 starts at bit 486 at 4x and 445 at 8x, but the settle span of
       64 updates then holds the beams out of ``TRACK`` for another 380 bits or more. At 4x
       two beams reach phase lock at bits 864 and 877 and two not before the step ends, and at
       8x all four lock at bits 830 to 857, so the sequencer fails four and two beams at the
       phase step. Every beam finds its first sync by bit 1,832. The eight ``aided_cal`` runs
       without the settle test pass with phase lock by bit 702. The bit-true replay agrees
       with the RTL. The shots would have to end about 60 bits earlier at 8x and more at 4x,
       or the settle test take fewer updates, to meet the budget with the settle test on. A
       first shot of half the window brings the 8x run within the budget but not beam 0 of
       the 4x run (document *Head frequency*, section Field choice).
   * - ``top4/hf_dropout_one``, ``top4/hf_dropout_all``, ``top4/hf_enable_load``,
       ``top4/hf_pull_in_events``, ``top4/hf_reset_bus``
     - Aided heads at 26 dB and +0.5 % with the phasor pull-in at the reset value of
       ``HF_PULL``, run on 0ec253f with the runner's seeds. Every dropout of
       ``hf_dropout_one`` and ``hf_dropout_all`` recovers with no error and no poll out of
       ``TRACK`` in the 1,000 bits after it, but one beam of each slips once and its frames
       leave the mark grid (beam 1 and beam 0). In ``hf_pull_in_events`` beam 0 slips once
       after its first frame. In ``hf_enable_load`` beam 3 coasts on -54,953 NCO LSB
       against its track at -36,748 and sends no frame before its dropout. In
       ``hf_reset_bus`` H is not kept confirmed across the bus reset. The bit-true replay
       and the register reads agree with the RTL in all five, and the causes are not traced.
   * - ``top4/hf_rate_step_1``, ``top4/hf_rate_step_5``, ``top4/hf_rate_step_6``,
       ``top4/hf_rate_step_7``, ``top4/hf_lock_loss_jump``
     - A step of the whole head's bit rate under crosstalk (each neighbour at -16 dB,
       canceller on, ``reacq_level`` 32 written at bit 16,000) must be recovered within
       the framer's loss limit and window plus one acquisition (5,052 bits at 512-bit
       frames) with no unerased error. No bit is left wrong and unerased in any of these
       rate-step tests. The failures of f605201 were traced in the bit-true replay of the
       RTL runs, which agrees with the RTL, and they have four causes.

       A locked outer beam is kept in spans. After each accepted mark the span of beam 0
       or 3 ends and reopens 9 to 110 bits later on the level test or on the average at
       15/16 of the level with three large strobes (see the error tests of the
       reacquisition flag on an outer beam). ``SOVA.guard_pre`` erases 63 bits ahead of
       each reopening, so a frame keeps unerased only what that gap has beyond 63 bits.
       The testbench places a frame only where 48 of 96 bits are unerased, so it cannot
       take such a frame as realigned while the framer is back on the marks. In ``hf_rate_step_7`` (-1.5 % to +0.5 %, aided) beam 0
       relocks at bit 19,636 and its framer realigns on the next mark and then takes every
       mark in its window, but its spans reopen 9 to 55 bits after the marks until the
       frame at bit 23,365, seven marks after the relock and 5,365 bits after the step.
       Beam 3 of ``hf_rate_step_6`` (aiding off) relocks at bit 21,672 and stays so to the
       end of the run.

       In ``hf_rate_step_5`` (the step of ``hf_rate_step_2`` on another seed) the beams
       stay in ``TRACK`` at the old rate until H is dropped at bit 18,534. The shared
       pull-in that follows makes H provisional at bit 19,011 at 169,234 NCO LSB, and the
       window of 131 x 256 LSB then reaches down to 135,698. The tracks of beams 1 to 3
       (119,108 to 132,936) lie outside it, and that of beam 0 (136,400) just inside.
       Beams 1 and 3 never reach ``TRACK``. Beam 0 enters it at bit 20,034 with its
       integrator 10,100 LSB off its track and leaves it near bit 21,000, beam 2 enters it
       at bit 21,709 42,800 LSB off its track and its framer slips at every mark, and H is
       never confirmed again. The cause is the shot estimate of the
       shared pull-in under crosstalk (see a wrong first shot of the phasor pull-in), not
       the reacquisition flag.

       In ``hf_rate_step_1`` (+0.5 % to -0.5 %, aided) H is provisional at 55,200 NCO LSB,
       within the window of every track (33,689 to 50,635). Beams 0 and 2 still enter
       ``TRACK`` with their integrators 6,200 and 17,900 LSB off their tracks (bits 19,706
       and 19,329), and they slip at every second mark or at every mark, which keeps their
       spans open. Beam 2 leaves ``TRACK`` near bit 22,700, relocks near its track and
       realigns seven marks after its first relock, 5,311 bits after the step. Beam 0
       relocks twice more, 8,100 and 14,100 LSB off its track, and never realigns. The
       test passed with windows of 256 strobes per member, where H was provisional later.

       In ``hf_rate_step_6`` beams 0 to 2 stay in ``TRACK`` at the old frequency after the
       step and leave it only about 4,850 (beam 1), 5,420 (beam 2) and 6,580 (beam 0) bits
       after it, under the exit test of the crosstalk timing settings. Their spans stay
       open meanwhile. Beams 1 and 2 relock at bits 24,964 and 24,498 and realign on the
       next mark, 7,580 and 6,888 bits after the step, and beam 0 does not realign by the
       end of the run.

       Apart from the step, some beams slip in their first acquisition. In
       ``hf_rate_step_1`` frames 1 to 6 of beam 3 carry the slip flag, in
       ``hf_rate_step_6`` the first frame of beam 0 is off its mark and the next carries
       the flag, and in ``hf_rate_step_7`` frame 4 of beam 2 carries it. In
       ``hf_lock_loss_jump`` beam 1 realigns only at bit 25,050, three marks after the
       first mark after its relock, which was not traced again.

       Replayed with the working level and the common step of 76f44d7 and 39c42fb (see the
       error tests of the reacquisition flag on an outer beam) on the same traces, the span
       of beam 0 in ``hf_rate_step_7`` stays closed from the mark at which it ends (near bit
       20,950), and that of beam 3 in ``hf_rate_step_6`` from near bit 23,530 to 25,680. That
       mend changes neither the pull-in of ``hf_rate_step_5``, the exit from ``TRACK`` of
       ``hf_rate_step_6`` nor the slips of the first acquisitions, so it is not applied.
       Whether it leaves wrong bits unerased there was not checked with the testbench.
   * - ``top4/hf_rstep_small_up``, ``top4/hf_rstep_small_down``, ``top4/hf_rstep_xt20``
     - Common steps of the head's bit rate at 4x, aided, leave bits wrong and unerased,
       which is data corruption. From +0.5 % to +0.8 % every new track rate lies within
       the window of H, yet beam 2 slips one bit in ``TRACK`` without a flag and leaves
       20 unerased errors from bit 18,328 to 18,414. H is then dropped at bit 18,830, every
       beam leaves phase lock, and beams 0 and 3 realign 7,435 and 5,523 bits after the
       step. From +0.5 % to +0.2 % beam 3 leaves 2 unerased errors at bits 18,432 and
       18,439 and realigns five marks after its relock. From +0.5 % to -1.5 % with each
       neighbour at -20 dB, beam 2 leaves bit 18,023 wrong and unerased and every beam
       realigns within 2,764 bits. The cause is not traced, and whether the phase error
       test of the reacquisition flag was on at these slips has not been read (see
       Weaknesses, phase error test of the reacquisition flag).
   * - ``top4/hf_rstep_8x_down``, ``top4/hf_rstep_nocanc``, ``top4/hf_rstep_up_noaid``,
       ``top4/hf_rstep_8x_up_noaid``, ``top4/hf_rstep_small_up2``
     - Common steps under crosstalk that leave no bit wrong and unerased but miss the
       recovery bound of 5,052 bits or the realignment within four marks of the relock.
       From +0.5 % to +0.7 % every new track rate lies 0.1 % or more inside the window of
       H, where *Head frequency* (Recovery after a common speed step) has the beams keep
       their marks. Beam 1 leaves the confirmed set at bit 18,493, H is dropped at bit
       18,898, every beam leaves phase lock, beam 2 delivers seven frames with the slip
       flag, beam 1 realigns 7,032 bits after the step, and H is not confirmed by every
       beam at the end.
       At 8x from +0.5 % to -1.0 %, aided, beam 0 realigns nine marks after its relock,
       5,987 bits after the step. With the canceller off and each neighbour at -20 dB,
       beam 3 realigns five marks after its relock. Without aiding, from -1.0 % to
       +0.5 % at 4x and at 8x, beams 2 and 3 stay in reacquisition spans to the end of the
       read, and beams 0 and 1 realign 5,430 to 6,346 bits after the step. The step inside
       a sync mark (``hf_rstep_mark``), the step at bit 4,000 just after first sync
       (``hf_rstep_early``) and the 2 % step of ``nrc_rdc1`` (``top/hf_rstep_rdc1_4x``)
       pass.
   * - ``top4/hf_lock_loss_step_seed2``
     - The aided lock loss step of ``top4/lock_loss_step4`` on channel seed 2, a step of the
       whole head from +0.5 % to -1.0 % at bit 22,000 under crosstalk, at the reset value of
       ``HF_PULL``. The step itself is recovered. H is dropped and confirmed again, beam 1
       relocks at bit 23,628 and realigns one mark after the first mark after its relock, and
       no bit is left wrong and unerased. The realignment check fails on the frames of the
       cold start before the step, because the timing loop of beam 1 slips in ``TRACK``
       there. The provisional H comes at bit 462, 0.19 % faster than the track of beam 1
       (about 0.24 % above the mean of the four tracks). Beam 1 is loaded with it and enters
       ``TRACK`` at bit 764 with its integrator still 0.17 % off. With the crosstalk gains of
       ``TRACK`` the proportional path cannot hold that offset, so the loop gains one strobe
       about every 530 bits, ten between bits 891 and 5,835. The phase error then sweeps the
       whole bit, so the integrator hardly moves, and the exit test (a span of 9,144 bits for
       such errors at these settings) takes the loop out of ``TRACK`` only at bit 6,098. It
       returns at bit 6,415 on its track and does not slip again before the step. The framer
       acts as specified. Each slip shifts the rest of its frame one place late, unerased,
       because ``reacq_level`` is written only at bit 16,000, and the next mark is accepted
       one bit late, so the next frame sits on its mark with the slip flag (frames 1 to 4 and
       6 to 9). Frame 0 is the first after the search and frame 5 starts at a mark accepted
       in the centre, so they carry no flag, yet 86 bits of frame 0 (bits 925 to 1,414) and
       111 of frame 5 (bits 3,501 to 3,975) are delivered wrong without erasure, and the
       meter places frame 5 one bit before its mark. The check of unerased errors starts at
       the step and does not count them. The slips follow from the value of H and the moment
       of entry. With a first shot of half the window H comes about 70 bits earlier and the
       cold start carries no flag (document *Head frequency*, section Field choice).
       ``timing_trace.py`` shows the slips only when every beam is replayed. A replay of beam
       1 alone, with the other beams silent, gets another H and enters ``TRACK`` 0.099 % off
       without a slip.
   * - ``top4/hf_cold_dropout``
     - Cold start of four beams at 4x, 26 dB and +0.5 % with each neighbour at -16 dB and a
       dropout on beam 2 from bit 500 to 2,000, aided at the reset value of ``HF_PULL``.
       Beam 2 enters ``TRACK`` at bit 2,223 and sends its first frame at bit 2,419, but then
       leaves ``TRACK`` and its frames leave the mark grid. The test passed with windows of
       256 strobes per member, and the cause is not traced.
   * - ``top/lock_loss_late_step_4x`` on ``top_reacq_step_4x_uniform`` (seed 10,
       ``reacq_confirm`` set)
     - No bit is left wrong and unerased, but after the relock at bit 9,862 the framer
       places frames by the flywheel and realigns on the mark grid only near bit 13,300,
       later than the lock loss checks allow. The cause is not traced.
   * - ``head_freq/random_seed-6``
     - The random test of the head frequency unit at seed 6 checks that its stimulus offers
       a member result while an angle is being computed. In the coverage build of ``make
       test`` (the CI run of 0ec253f) the run reaches only 4 shots and offers no such
       result, so that reach check fails, with no error of the unit against its reference.
       The same test in the build without coverage reached 11 shots with 444 such results
       and passed, and the cause of the difference was not traced. With shots of
       ``shot_results`` windows per member the seed draws ``shot_results`` 2, ``win_shift`` 5
       and one shot, and the build without coverage reaches 3 shots and offers no result
       during an angle, so the reach check fails there too, again with no error of the unit
       against its reference. In the coverage build of the CI run of 2ee28fe it passed.
   * - ``top4/hf_phasor_8x_minus2_xtalk``, ``top4/hf_phasor_4x_plus2_xtalk``
     - Cold starts of four beams at 26 dB with track rates within 0.1 % and each neighbour at
       -16 dB, aided, with the phasor pull-in at the reset value of ``HF_PULL``. Every beam
       must find its first sync by bit 3,000 and keep its frames on the mark grid. At 8x and
       -2 % H becomes provisional at bit 464 within the window of every track and every beam
       sends its first frame by bit 2,494, but the frames of beam 0 leave the mark grid after
       its first frame at bit 950, while its integrator in ``TRACK`` lies up to 10,792 NCO
       LSB (0.13 %) from its track, inside the window. At 4x and +2 % H becomes provisional
       at bit 448, 541 NCO LSB from the track of beam 0, but that beam enters ``TRACK`` only
       at bit 3,083 and sends its first frame at bit 3,419. This test passed with windows of
       256 strobes per member, where H came near bit 800. The beams see the whole leak of
       their neighbours, as the canceller is off in these tests, and the causes are not
       traced. The bit-true replay and the register reads agree with the RTL in both. The
       seven other ``hf_phasor`` tests pass.
   * - ``top/drop_edge_4x`` on seed 3 with uniform runs at phases 0.5 and 0.75, on seed 10
       at phase 0.75, and on seed 16 at +2 %
     - Eight dropouts to 10 % of 200 bits with a sharp edge (onset 0) at 4x and 20 dB, from
       bit 3,000 plus the phase and 1,400 bits apart. ``defect_o`` must be high from t0 + 32
       cycles to the end of full depth (*Front-end control*, Detection delay). In one dropout
       of each run it rises for good only at t0 + 35, t0 + 34, t0 + 33 and t0 + 33. Seeds 10
       and 16 are on the model channel itself (max-entropic runs), and seed 3 has runs drawn
       uniformly from 3 to 9 bits. The bit-true model gives the same delays. In its trace of the
       dropout of seed 3 at phase 0.5, the short level first lies deeper than the depth at t0
       + 23, is back at or just above the depth (-86 to -82) from t0 + 26 to t0 + 29, which
       restarts the count of deep cycles, and the flag rises at t0 + 35. A dropout to 10 % at
       20 dB settles only about 120 to 130 steps below the smoothed level, so noise near the depth can restart the
       wait of 8 cycles. With the wait removed, the model flags the late dropouts of seeds 3
       and 10 at t0 + 24 and t0 + 19.
   * - ``top/level_drop_case`` on ``top_level_drop_model_20db`` (seed 25, code latency 16)
     - The signal alone falls by 6 dB at bit 6,000 at 4x and 20 dB. The loops follow the new
       level from bit 6,120, and the dropout flag then holds them at bits 6,202 to 6,203. It is
       the only hold after the fall, so the count of *Front-end control*, Register defaults,
       is met, but the test allows no hold once the loops have followed. The bit-true model
       gives the same hold.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - timing-loop latency at most 12 cycles, detection latency constant and at most 96 bits
     - Met (``make test``). From the ADC port to the first change of the NCO phase or mu the
       worst case is 11 cycles at 4x and 8x, at 0 and +-2 % offset and at every strobe
       alignment (``top/timing_latency_*``). The detection latency is 64 strobes in
       ``nrc_rdc1`` and 82 strobes in ``nrc_rdc4`` with the canceller, constant at 4x and 8x
       and equal to ``BUILD.detect_latency`` in each build (``top/detect_latency_4x``,
       ``_8x``, ``top4/xtc_detect_latency_4x``, ``_8x``).
   * - bit-true RTL within 0.3 dB of the floating-point model at BER 1e-3
     - Met at commit 64254e6 (``make accuracy``, 15 to 20 dB), with the same crossings as at
       4f2f936. At 4x the RTL crosses 1e-3 at
       15.22 dB against 15.21 dB (+0.01 dB, and +0.23 dB at 1e-4). At 8x it crosses at
       15.17 dB against 15.11 dB (+0.06 dB, and +0.04 dB at 1e-4). Every point from 15 to
       20 dB counts at least 205,824 bits and has no slip.
   * - canceller rule for an inactive neighbour, proved
     - Met. ``xtc_rules_inactive0`` and ``xtc_rules_inactive1`` (a neighbour that is never
       active adds nothing and its taps only follow writes and clears) are proved unbounded
       at the shipped T = 5 by induction with helper assertions (``smtbmc yices``, depth 4)
       and run in ``make formal``, in 39 and 15 seconds beside other jobs. The rule has no
       concurrent assertion, so in simulation it is checked by the neighbour tests of
       ``dv/unit/xtc`` against the bit-true model.
   * - dropout recovery, 95 % of 200 seeded dropouts within 100 bits with no slip
     - Met on the ``nrc_rdc1`` RTL of 64254e6, with the two-bit wait of the dropout test
       (4x run on 5202b59, whose ``nrc_rdc1`` RTL is the same). ``make campaign`` recovers 199
       of 200 seeded dropouts (99.5 %) at 4x and 197 of 200 (98.5 %) at 8x (``CAMPAIGN_MODE=8x``) within 100 bits with no slip at 26 dB and
       offsets across +-2 %. The miss at both ratios is seed 1013 (bit 13,491, 3,767 bits,
       -1.99 %, offset code). At 8x seed 1024 also misses twice (bit 7,465, 2,621 bits,
       errors in the span, and bit 38,311, 3,284 bits, offset code, both at -1.13 %).
   * - acquisition, lock and first sync within 3,000 bits from a +-2 % offset
     - Missed under the sequencer at 8x (below). ``make acquire`` finds the worst first sync
       at bit 2,448 over 20 seeds at each of +2 % and -2 % on ``nrc_rdc1`` at 4x and 8x
       (worst 2,316 and 2,448 at 4x, 2,406 and 2,357 at 8x) at 64254e6, as at 4f2f936. On the same design it
       finds the worst at bit 2,027 over 40 beams at each offset on ``nrc_rdc4`` under the
       calibration sequencer (1,991 at +2 %), and no beam fails a step. The same target fails
       on its crosstalk grid (see acquisition of ``nrc_rdc4`` under crosstalk). Under the
       sequencer at 8x, 26 dB and +1.14 %, four of the eight seeds of ``top4/acq_cal_phase_8x``
       in the suite fail a beam at the phase step (see Failing tests and acquisition margin).
       Fifteen further seeds of that test (seeds 320 to 818, eight max-entropic and seven
       uniform) at offsets drawn within +-2 % and AFE latencies of 10 to 24 pass, with the last
       beam first seen in phase lock by bit 715 of the count. The fifteen drawn runs of
       ``top/acq_cal_8x_*`` on ``nrc_rdc1`` pass as well, with phase lock seen by bit 702.
       At 20 dB the ``acq20_*`` tests, which load a bank designed for the channel, reached
       phase lock at bits 443 to 716 in 20 runs at 4x and 8x and +-2 % (the suite seed of
       each test and seeds 2 to 5) and took the first mark at bit 960 in every run. Copies
       of their cases at 23 dB gave phase lock at bits 430 to 482 in 12 runs (seeds 1 to 3).
       With the pass-through bank the loop does not lock at 8x and 20 dB (see acquisition
       with the pass-through bank).
   * - 600 MHz on ASAP7 after routing
     - Routed with no router DRC violation and no negative setup or hold slack at WC and BC
       for ``nrc_nco``, ``nrc_timing``, ``nrc_interp``, ``nrc_apb_bridge``, ``nrc_fe_ctrl``,
       ``nrc_apb_receiver``, ``nrc_calseq``, ``nrc_framer``, ``nrc_qmon``, ``nrc_outbuf``,
       ``nrc_viterbi_acs``, ``nrc_posteq`` (TAPS 3), ``nrc_preeq``, ``nrc_sova_memory``
       (DEPTH 16), ``nrc_regbank``, ``nrc_head_freq``, ``nrc_beam_fade`` and ``nrc_xtc``
       (TAPS 3) (``make pnr``), each unit on its own at 600 MHz on ``clk_i`` and 100 MHz on
       ``pclk_i``. The soft-output path memory and the post-equalizer are past 40,000 cells
       each at full size, so they and ``nrc_sova`` around the path memory are laid out at a
       reduced size through a parameter (``UNIT_PARAMS="DEPTH 16"`` and ``UNIT_PARAMS="TAPS
       3"``). ``nrc_xtc`` is still past 40,000 cells at
       ``UNIT_PARAMS="TAPS 3"`` and is laid out so.

       A layout is stale when a logic change to one of the unit's module files follows the
       commit that recorded the layout (``git log`` on the files). The README gives each
       layout with the commit of its design, and every layout listed there times recovery
       and removal from the reset port. None is stale but ``nrc_regbank``, whose layout of
       a793591 holds the earlier reset value of ``HF_PULL`` (0x0804_3653). The present reset
       value differs in six flops, which was not laid out again, and is timed in ``make synth``
       of ``nrc_rdc4``.
       ``nrc_outbuf`` meets hold at WC by only +4.1 ps and ``nrc_beam_fade`` by +11.3 ps.
       ``nrc_timing`` is laid out with the phasor sums of ``nrc_rdc4`` (``UNIT_PARAMS="HF_EN
       1"``, ``UNIT_LIST=rtl/nrc_rdc4.f``), and ``nrc_head_freq`` at four beams with its
       angle unit.
       ``nrc_regbank`` is laid out with two beams and the canceller decode of ``nrc_rdc4``
       (``UNIT_PARAMS="NUM_BEAMS 2 XTC_EN 1"``, ``UNIT_LIST=rtl/nrc_rdc4.f``), of a793591.
       Its detailed routing peaks at 14.1 GB with four threads, so it needs the host nearly
       to itself. Its first layout missed WC setup by 83.6 ps on the combinational path from its
       ``shared_i`` input ports through the preset table's read multiplexer to its
       ``shared_o`` output ports, and the registered read of the table mended it.

       ``nrc_viterbi_acs``, ``nrc_regbank`` and ``nrc_outbuf`` are laid out at 25 % core
       utilization instead of 40 %, because of their port count or the output buffer memory.
       The first layout of ``nrc_viterbi_acs`` was stopped in detailed routing when the host
       ran out of memory, and the second, at 25 % core utilization, passes. The first layout
       of ``nrc_outbuf`` stopped in macro placement because the memory (88 um tall with its
       halo) did not fit a core sized at 40 % utilization, and the second, at 25 %, passes.
       ``nrc_viterbi`` and ``nrc_sova`` (with a path memory of depth 16, ``UNIT_PARAMS="DEPTH
       16"``) are laid out whole, so their own registers outside ``nrc_viterbi_acs`` and the
       path memory are timed with wires. The registers of ``nrc_beam`` itself are timed by
       ``make synth`` only.
   * - faded spans, no two unerased errors within 64 bits
     - Met on ``nrc_rdc1`` at every condition the suite runs. Measured with
       the testbench's fade check from the fade's start to 1,000 bits after its end
       (``make test``) by ``top/fade_8x``,
       ``top/fade_4x``, ``top/fade_slow_20db``, ``top/fade_slow_20db_8x``,
       ``top/fade_slow_minus2``, ``top/fade_slow_plus2``, ``top/fade_edge_20db``, the fade
       cases on two further channel seeds at each ratio (``top/fade_seeds_4x``,
       ``top/fade_seeds_8x``), ``top/fade_8x_20db``, ``top/fade_4x_20db`` (seeds 4 to 6) and
       ``top/fade_8x_minus17``. The fade flag stays set until the error average falls below
       three quarters of ``fade_level``, and its average is held while a loop is out of lock
       with the flag set. The errors left are channel errors with their LLRs, not corrupted
       data. On ``nrc_rdc4`` the rule was missed before the change at 4x, 20 dB and +0.52 %
       with a 17-tap windowed-sinc low-pass bank (cutoff 0.6 of the bit rate), where beam 0
       delivered unerased wrong bits at bits 8,726 and 8,777 before the flag rose. With that
       bank the error average before the fade sits near 320 in the bit-true model, and it
       reaches only 380 to 394 about 1,000 bits into the edge, where the gain code passes
       ``fade_rise`` and the detector already errs. ``top4/fade_4x_20db`` checks the rule on every beam of
       ``nrc_rdc4`` with that bank and passes after the change (seed 1). It passed on the
       design before the change too, so the reported miss is not reproduced by the suite.
       ``top4/fade_4x_20db_uniform`` runs the same fade on run lengths drawn uniformly from 3
       to 9 bits and passes. In 141 runs of that channel (seeds 1 to 141, AFE latency 10 to
       24, raised-cosine edges of 2,300 to 2,497 bits) no beam had two unerased errors within
       64 bits in the judged span, and no beam more than one. Edges of unequal length were
       not run, because the channel model makes both edges alike.
   * - cell count
     - On the release 1.0 design ``nrc_rdc1`` synthesizes to 257,936 cells with a worst slack
       of +214.5 ps at the slow corner (``make synth``), against the plan's estimate of about
       60,000 per beam. The soft-output path memory (about 68,000 cells) and the LMS
       post-equalizer (about 48,000) dominate, shares measured on an earlier design. At 4f2f936
       ``nrc_rdc1`` synthesized to 264,054 cells with +146.7 ps. At 64254e6, with the two-bit
       wait of the dropout test, it synthesizes to 264,550 cells with +66.6 ps, and its reset
       stage flops meet recovery at WC by +1,561.5 ps and removal at BC by +25.9 ps (flops on
       leaves alone +1,411.4 ps and +41.9 ps). ``make synth
       SYN_TOP=nrc_rdc4`` with a canceller in every beam gives 1,193,636 cells with +23.0 ps,
       recovery +1,560.1 ps and removal +31.8 ps at 4f2f936, in 55 min, against 905,455 cells
       and +188.2 ps on the release 1.0 design without the cancellers. At 64254e6, with the
       phasor pull-in and the two-bit wait of the dropout test, ``nrc_rdc4`` synthesized to
       1,221,498 cells and missed setup at WC by 52.8 ps, from the mode register of the
       pre-equalizer control into the peak and bottom registers of the envelope measure of
       ``nrc_fe_ctrl``, where the mode term was added to the decay shift ahead of the barrel
       shifter. At faf5354 the mode halves the shifted span just ahead of the subtraction, and
       ``nrc_rdc1`` synthesizes to 263,606 cells with +267.6 ps and ``nrc_rdc4`` to 1,220,597
       cells with +307.5 ps. The reset stages meet recovery at WC by +1,561.5 ps and
       +1,560.1 ps and removal at BC by +25.9 ps and +31.8 ps, and the flops on leaves alone
       by +1,411.4 ps and by +41.9 ps and +52.1 ps. The worst path of ``nrc_rdc4`` now runs
       from the mode-change marks of the pre-equalizer control into the lock measure of the
       timing loop. The canceller's largest
       store is its error-latency store of 32 entries, about 1,000 bits, so no array over
       4,096 bits is left in flops.
   * - gate-level check, the netlist passes one top-level test and leaves reset from X with
       every control output known
     - Met on the release 1.0 netlist of ``nrc_rdc1`` (257,936 cells), ``make gate``. From X
       in Icarus every control output is known after reset, and ID and 26 global registers
       read their header values. Every ``DFFASRHQNx1`` flip-flop has its set or reset tied
       high (18,232 instances). ``top/read_4x`` on the netlist flattened into the ASAP7
       Liberty cell functions passes its bit-true compare (717 beats, every bit, LLR and flag
       equal to the model), in a 45 min 43 s build and run at 11.0 GB peak. The netlist
       before it failed the compare with LLRs off by 1 to 4, from post-equalizer registers
       that the synthesis front end tied to x (review row DR-32). ``make gate-faults`` on the
       release netlist, run after the release, fails ``make gate`` on both planted faults in
       the check that their rows name (``frame_len_reset`` by the Icarus register check,
       ``llr_inverted`` by ``top/read_4x``, LLR -32 at beat 0). ``make gate`` on the netlist
       of d7d0ca3 passes (18,492 flip-flops, 221 with the reset and 18,271 with the set tied
       high, ID and 28 global registers read with their header values, ``HF_CTRL`` ending
       with PSLVERR because ``nrc_rdc1`` does not map it, and ``top/read_4x`` equal to the
       model) in 2,782 s. On the netlist of 4f2f936 the flip-flop check (18,742 instances,
       222 with the reset and 18,520 with the set tied high), the flip-flop model check and
       the Icarus reset and register check (30 registers read) pass, and ``top/read_4x`` on the
       flattened netlist is equal to the model (717 beats, no bit error), in 42 min with a
       2,009 s build at about 11 GB.
       On the netlist of faf5354 (the two-bit wait of the dropout test and the shortened
       decay path of the envelope) the flip-flop check (18,746 instances, 222 with the reset
       and 18,524 with the set tied high), the flip-flop model check and the Icarus reset and
       register check (31 registers read) pass, and ``top/read_4x`` on the flattened netlist
       is equal to the model (717 beats), in 47 min with a 2,281 s build.
       ``make gate-faults`` has not been run on a later netlist.
   * - CI time, half an hour on 8 cores and within 120 minutes on 2 cores
     - Missed on 8 cores, and on 2 cores by estimate, not measured there. The clean-clone
       ``.ci/run`` of 6e7a1ce took 2,106 s (35 min 6 s) on 8 cores with the machine otherwise idle, and its
       parts reported 14,614 CPU seconds (lint and elab 61, ``make test`` 10,241,
       ``make coverage`` 10, ``make formal`` 585, ``make mutants`` 3,720), so a 2-core
       machine kept busy would need at least 122 minutes. It failed only on a coverage
       exclusion whose line had moved, which is mended. The clean-clone ``.ci/run`` of 2ee28fe took
       4,066 s (67 min 46 s) on 8 cores while a synthesis of ``nrc_rdc4``, a unit layout,
       ``make acquire``, ``make accuracy`` and a gate-level build shared the machine. Its
       parts reported these CPU times (user and system), 16,128 s in all, so a 2-core machine
       kept busy would need at least 134 minutes:

       * lint and elab, 64 s
       * ``make test``, 11,313 s, in which the wall times of the ``top4`` tests add up to
         10,520 s, those of the ``top`` tests to 2,534 s, the model tests to 1,082 s and the
         unit tests to 337 s, beside 16 builds
       * ``make coverage``, 9 s, which only merges the data of ``make test``, because every
         test runs once, on the coverage build
       * ``make formal``, 604 s
       * ``make mutants``, 4,078 s, of which the unmutated ``top`` and ``top4`` copies took
         3,570 and 2,557 s of wall time

       Part of that CPU time is the contention of the shared machine. Most of the time of a
       top-level test is the Python bit-true replay (28.6 of about 42 CPU seconds for
       ``top4/qmon4``), and its profile is spread over every unit model, the largest share
       being the canceller (22 %) and the front-end control (12 %). Since that run, the 30
       head frequency tests of ``top4`` check their register reads in the replay of the
       bit-true compare (``compare.py --reads``) instead of a second replay. On the traces of
       ``top4/hf_phasor_4x_plus2`` the two replays took 16.2 and 17.0 CPU seconds and the
       joined one 15.5, which scaled by the cycles of the 30 tests saves about 1,050 s in
       ``make test`` and about 120 s in ``make mutants``. That puts a run at about 15,000 CPU
       seconds, at least 125 minutes on 2 cores, still over the limit, and this estimate was
       not measured by a whole run. In that run the miter of m59 failed at its 900 s
       wall-clock time-out at nice 15. With the invariants of the mutant document it proves
       in 146 CPU seconds.
       Every test, proof and mutant run is now limited in CPU time and in no wall time (3,600
       s a process for tests and mutants, 1,800 s for ``make formal``), so that a loaded
       2-core machine stretches a run but cannot fail it by a time-out. ``.ci/run`` prints the
       wall and CPU time of each part. With ``--jobs 1``, Verilator puts every output file of a
       build into one group, the 23 MB initial block of ``tb_top4`` included, and that group is
       compiled with ``-Os``. It ran for over 23 CPU minutes without finishing, because the
       unoptimized rule of ``dv/run_tests.py`` applies only to a file compiled alone. From two
       jobs on, that file stays alone (seen in a verilation of ``tb_top4`` at ``-j 2``), so
       ``.ci/run`` on 2 cores is not affected.
   * - coverage, 90 % of lines and branches and every cover point
     - Met on lines and branches, and every cover point is hit once the ``aligned`` runs of
       the head frequency unit are counted. In the CI run of 2ee28fe ``make coverage`` gave
       99.9 % of lines (2,796 of 2,800) and 99.7 % of branches (2,288 of 2,296) with every
       exclusion of the coverage document applied and the listed failing tests counted, but
       43 of 45 cover points, because with the present reset value of ``HF_PULL`` no
       top-level test confirms two beams in one cycle (``c_two_confirmed``) or loses one
       confirmation while another is gained (``c_lost_with_confirm``). The unit test
       ``head_freq/aligned`` (seeds 13 and 14) was added after that run and hits them 15 to
       38 times each in its coverage build, and the whole target was not run again.
       ``nrc_phasor_angle`` and ``nrc_timing_phasor`` reach every line and branch, and
       ``nrc_head_freq`` every line and 102 of its 103 branches. On a tree before the
       cover points of ``nrc_head_freq`` were added, the same target gave 99.8 % of lines
       (2,325 of 2,329), 99.7 % of branches (1,977 of 1,983) and 34 of 34 cover points, 14 of
       them on the canceller's rules, with every exclusion of the coverage document. On that
       tree ``nrc_xtc`` reaches 99.1 % of lines and 99.1 % of branches. Not reached are two post-equalizer lines, two lines and
       two branches of the canceller's output saturation function, and one packer queue arm
       (see output queue of the beat packer). The saturation function's arms end in a
       ``return``, which Verilator does not count (see arms that Verilator does not count),
       although ``xtc/model_full_range-1_mu-0_leak-0_writes-300_gaps-1`` requires outputs at
       both rails.
   * - proofs
     - Met (``make formal``). Every proof passes, ``hold_timing`` with the new lock fields
       free, ``hold_xtc`` (post-equalizer and canceller frozen through a hold, one snapshot),
       ``detect_xtc`` (one bit per strobe at 82 strobes through the canceller) and
       ``xtc_rules_inactive0`` and ``_inactive1`` included. All are unbounded except
       ``apb_reset``, which is bounded at 52 steps, past the 50 steps of its reset-epoch
       case. The progress proof of the timing loop on the head frequency unit
       (``timing_progress``, with a cover of the shared exit) and the head frequency proof
       (``head_freq``, at two beams) are among them. ``make formal`` passed in the clean-clone
       ``.ci/run`` of 673280d.
   * - mutants, every planted fault caught and at most two waived
     - Met on 0ec253f, where of 59 rows 52 are killed, 5 proved equivalent (m01 and m35 by
       eqy, m32 and m36 by the sequential miter of ``dv/mutants/miter`` at 3 taps, m59 by
       the miter of ``nrc_timing_phasor``) and 2 waived (m16, m29), and none is open. In the
       clean-clone ``.ci/run`` of 2ee28fe every row was run by ``make mutants``, with the
       same 52 killed (m60 now by ``top4/hf_phasor_4x_plus2_block7``, which writes
       ``win_shift`` 8), m01, m32, m35 and m36 proved equivalent and m16 and m29 waived, but
       the miter of m59 gave no result within its wall-clock time-out of 900 s beside the
       other jobs of the machine, so that run failed the target. That proof now takes 146
       CPU seconds and runs under a CPU-time limit instead. ``nrc_timing_phasor`` did
       not change after 0ec253f. Eight rows (m31 to m38) are on ``nrc_xtc``, six (m39 to m44) on the lock entry, exit and off-grid lines
       of ``nrc_timing``, seven (m45 to m48 and m50 to m52) on ``nrc_head_freq`` and the
       load, clamp, shared pull-in and return lines of the timing loop, and eight (m53 to
       m60) on the phasor pull-in, and 30 rows are in control logic. The rows up to
       m52 were run by ``make mutants`` in the clean-clone ``.ci/run`` of 673280d. The row m49 left the table with the run-length
       share pipeline of ``nrc_head_freq``. The row m31 is caught by
       ``xtc/model_own_mode-1``, because its earlier test fails unmutated.
   * - crosstalk canceller (later work), inner beam of ``nrc_rdc4`` at BER 1e-3 within 0.5 dB
       of the channel without crosstalk, each neighbour at -16 dB and skews within +-8 bits,
       taps converged from zero within 20,000 bits
     - Missed in the floating-point receiver on each beam's own timing loop, with the
       crosstalk lock settings, the settle test at its reset fields and head frequency
       aiding with the phasor pull-in at the earlier reset value of ``HF_PULL`` (one window
       of 256 strobes per member, 0x0804_3653) and the move limited to the pull-in range
       (``make xtalk XTALK_JOBS=2``, not yet run at the present reset value, about 203,500 counted bits per
       point, T = 5, every SNR from 15 to 21 dB). The inner beam with the canceller crosses
       1e-3 at 19.56 dB, against 15.18 dB without crosstalk (+4.38 dB). At 15 to 19 dB the
       provisional H lies 2.9 % to 3.3 % off every beam's rate, at an edge of the pull-in
       range, and the points slip 3 to 24 times. At 20 and 21 dB H lies within 0.14 % and
       the inner beam reaches BERs of 6.9e-5 and 0. The inner beam's taps settle by bits
       6,000 to 45,000, and only at the end of the run at 15 dB. The outer beams settle by
       bit 4,000 and do not reach 1e-3 in 15 to 21 dB (best 1.01e-3, beam 3 at 21 dB). With
       shots of 3, 4 and 4 and 16 results, the schedule before the present reset value, the
       same run crossed at 17.70 dB (+2.52 dB) with H within 0.10 % to 0.54 % of every rate.
       The bit-true RTL on the same channel (``make xtalk-rtl XTALK_JOBS=4``, without
       aiding) gives the best value: beam 2 crosses at 15.91 dB (+0.74 dB) and beam 1 at
       16.15 dB (+0.98 dB). Its inner-beam taps settle by bits 6,040 to 8,020 where no slip
       follows, by bit 25,030 on beam 2 at 17 dB, and only after the last slip at 15, 16 and
       19 dB (up to bit 192,040). At 26 dB ``top4/xtc_converge`` (``make test``) converges
       but fails on 14 slips of beam 3, which leaves ``PULL_IN`` 0.31 % off and enters
       ``TRACK`` 0.61 % off in the bit-true replay (see Failing tests). The crosstalk-free
       timing diagnostic (``xtalk.py --oracle``) was not rerun.
   * - bit-true RTL of ``nrc_rdc4`` within 0.3 dB of the floating-point receiver with the
       canceller, inner beams, each neighbour at -16 dB
     - Missed on beam 2 in the RTL's favour (``make xtalk-rtl XTALK_JOBS=4``, crosstalk settings
       of the timing unit, about 206,000 counted bits per point from 15 to 21 dB). Beam 2
       crosses 1e-3 at 15.91 dB against 16.48 dB (-0.57 dB), because the floating-point loop
       slipped 18 times at 16 dB. Beam 1 meets it (16.15 dB against 16.16 dB, -0.02 dB). At the
       points where neither side slips the two agree within 0.07 dB, and on beam 2 at 18 dB
       within 0.32 dB. With the canceller the RTL slipped 103 times and left ``TRACK`` 24 times
       over the 28 beam points, most of them at 15 dB and on the outer beams, 4 slips and 2
       exits on beam 1 and 13 and 2 on beam 2. The first run of this target, before the skew
       fields reached every neighbour of the channel, missed by +2.10 dB on beam 1.
       At the present reset value of ``HF_PULL`` the script was run only over 8,000 bits per
       point (``xtalk.py ... --bits 8000``), which counts too few bits for a BER. There the
       provisional H lay within 0.15 % of every rate at 16 to 21 dB and 2.3 % to 2.5 % off at
       15 dB.
   * - no slip and no exit from ``TRACK`` under crosstalk, 15 to 21 dB, 2x10^5 bits per
       point, canceller off and on
     - Missed (``make xtalk XTALK_JOBS=2``, the run above, aided). The 42 crosstalk points
       of three beams gave 442 slips and 12 exits from ``TRACK``, 0 to 85 slips and 0 to 4
       exits per point. By SNR from 15 to 21 dB the slips were 232, 81, 54, 52, 19, 4 and 0,
       and the exits 10 at 15 dB and 2 at 20 dB. Ten points had neither. Most slips come
       with an H at an edge of the pull-in range (15 to 19 dB), but beams also slip with H
       within 0.14 % of every rate (20 dB). The cause was not traced per point. In the study
       of the document *Head frequency* the settle test keeps aided beams in ``ACQUIRE``,
       whose gains slip under crosstalk. The same settings without aiding (``xtalk.py
       --no-aid``) were not run. With the earlier lock settings of *NCO, interpolator and
       timing loop*, section Lock under crosstalk, and no aiding, the same target gave 114
       slips and 42 exits. A run of the 15 and 21 dB points with the specified shared
       pull-in (before the phasor pull-in) gave 322 slips and 14 exits over 12 points.
   * - erasure of a real loss of lock under crosstalk (no unerased error between the loss
       and the end of the span)
     - Missed at 26 dB on channel seed 2, and at low SNR. Once the canceller has converged,
       the short error average of beam 1 stays at 26.5 or less in the units of
       ``reacq_level`` while locked, and
       reaches 49.5 after a half-bit jump and 36.75 to 51.5 in every 256-bit window after a
       bit-rate step, so a level of 32 written after convergence separates them (*Beam
       datapath*, section Reacquisition flag). With that level and ``reacq_confirm`` set, the
       half-bit jump and the bit-rate step of ``nrc_rdc4`` pass on the suite's channel seeds
       (``make test``, ``top4/lock_loss_*``), and each beam leaves ``TRACK`` within the stated
       span. ``top4/lock_loss_step4`` leaves no unerased error and erases 12,937 bits from the
       step to the end of the realigned frame. ``top4/lock_loss_step4_seed2`` (channel seed 2)
       leaves none and erases 6,225 bits. At low SNR no level
       fits, because a locked beam reaches 42 (inner beam with the canceller, 16 dB) to 60 (outer beam, 15 dB) while a half-bit
       phase jump lifts the average only to 43 or 44.
   * - reacquisition level on ``nrc_rdc1``
     - The lock loss tests of ``nrc_rdc1`` at 26 dB (``top/lock_loss_*``) pass with
       ``reacq_level`` 34 and ``reacq_confirm`` at 0. The half-bit jumps and the 1.5 %
       bit-rate steps at 4x and 8x leave no unerased error, the steps erase 3,860 and 1,068
       bits, and each loop leaves ``TRACK`` within the stated span. At level 40 the steps
       left 26 and 5 unerased errors. The
       short error average of a locked beam reached 27 at 4x and 32 at 8x in the bit-true
       replay of four channel seeds, so the margin at 8x is small and a long read at 8x
       can open spans on a locked beam (*Beam datapath*, section Error level without
       crosstalk). In the same replays a count of error magnitudes of 14 LSB or more
       among the newest 32 strobes separates the two better. A locked beam reached 2 at
       4x, 4 at 8x and 2 on beam 1 of ``top4/lock_loss_step4`` after convergence, while
       before the last strobe at which ``guard_pre`` 63 still reaches the first mistimed
       bit the count reached at least 6 at 4x and 7 at 8x. The span now also opens on six
       such strobes in 32, with the magnitude scaled from ``reacq_level`` (14 LSB at 34).
       With it ``top/lock_loss_late_step_4x`` passes on channel seeds 1 and 4. A third test,
       the average at 15/16 of the level with three large strobes, opens the span within
       ``guard_pre`` on ``top4/reacq_step_4x`` (seeds 3 and 4), ``top4/hf_rate_step_4`` and
       ``top4/lock_loss_step4_seed2``, which failed before it. The step at bit 7,000 at 8x
       on channel seed 2 (``top4/reacq_step_8x`` on ``top4_reacq_early_step_8x``) leaves no
       unerased error on any beam.
   * - frames erased whole with ``reacq_confirm``
     - With ``reacq_confirm`` set, the frame that starts at a realignment or at a slip
       taken in the window lies inside the span and is erased end to end, which the ECC
       cannot rebuild, even after a half-bit jump that the loop pulls back in ``TRACK``.
       With the setting at 0 the same frame is delivered, but a loop that declares lock
       on a wrong frequency slips at almost every mark, and each mark ends the span
       (``top4/lock_loss_step4`` left 29 unerased errors so). The rdc1 lock loss checks
       need the realigned frame to be placed by its unerased bits, and with the setting
       at 1 ``top/lock_loss_jump_8x`` and ``top/lock_loss_step_8x`` on seed 11 fail that
       check with no unerased error, so those tests run at 0.
   * - acquisition of ``nrc_rdc4`` under crosstalk, every beam in ``TRACK`` and at its first
       sync within 3,000 bits from +-2 % at 4x and 8x, 15 and 26 dB
     - Missed at 15 dB (``make test``, ``top4/xtalk_acq_*``). With the crosstalk settings of
       the testbench, ``top4/xtalk_acq_4x_plus2_15db`` reaches ``TRACK`` at bits 1,627 to
       2,935 on beams 0 to 2 and never on beam 3, and the sequencer fails every beam at bit
       904 (see Failing tests). The first attempt, with thresholds of 170, reached
       ``TRACK`` at bits 1,253 to 1,927, and the sequencer's phase budget failed the beams.
       At 15 dB the beams also reach ``TRACK`` only at bits 978 to 1,266 without crosstalk.
       ``top4/xtalk_acq_8x_minus2_26db`` passes on its suite seed, and fails on channel seeds
       2 and 4. The grid of eight cases of ``make acquire`` with 20 seeds each ran with the
       earlier crosstalk settings (thresholds 170, ceiling 63, off-grid 160) and on the design
       before the canceller's reference line took in the post-equalizer centre tap. There 391
       of 640 beams reached ``TRACK`` and their first frame within 3,000 bits, 122 of 320 at
       15 dB (28 never reached ``TRACK`` and 73 took no frame) and 269 of 320 at 26 dB. One
       run of 160 passed every check (8x, -2 %, 26 dB), and in 155 the sequencer reported
       failed beams, so ``make acquire`` reports a failure. At 474670a and again at 4f2f936,
       with the crosstalk cases run as ``dv/top/acquire.py --builds xtalk`` runs them (without
       the ``+hf_aid=0 +settle_en=0`` of the test list), the sequencer reported failed beams
       in all 160 runs (``CAL_STATUS`` 0x0f06 in most), and some runs took no frame or never
       reached ``TRACK``. At 4f2f936 the worst first frame of each point lay between bits
       3,310 and 3,963. The bit-true replay agreed in every run. With head frequency aiding (``top4/hf_cold_*``, one seed per case at 4x and
       8x, 15 and 26 dB) no beam met the target (see Failing tests).
   * - recovery of ``nrc_rdc4`` with the head frequency from a speed step common to every
       beam beyond the aiding window, and from a loss of lock on one beam while the others
       stay confirmed, within the bound that the specification states and with no unerased
       error in between
     - Missed (``make test``, on 64254e6). The bound is stated in the document *Head
       frequency*, section Recovery after a common speed step, and derived from its rules.
       No rate-step test leaves a bit wrong and unerased, and ``top4/hf_rate_step_2`` (+0.5 %
       to -1.5 %) recovers within it. In ``top4/hf_rate_step_1``, ``_6`` and ``_7`` an outer
       beam that has relocked is kept in reacquisition spans that reopen after each mark. In
       ``_5`` the shared pull-in after the drop of H leaves H beyond the window of the
       tracks, in ``_1`` two beams enter ``TRACK`` off their tracks and slip, and in ``_6``
       (aiding off) the inner beams leave ``TRACK`` 4,850 to 6,580 bits after the step. In ``top4/hf_lock_loss_jump`` beam 1 realigns three marks after
       its relock (see Failing tests, traced on f605201).

Features not built
------------------

Every feature of the first release is built and runs at the top level. The layouts listed above
are not complete.

The head frequency unit ``nrc_head_freq`` of ``nrc_rdc4`` and the aiding in the timing loop are
built, with the phasor pull-in of the shared set. The unit suites ``timing``, ``regmap``,
``calseq`` and ``apb`` pass on it (CI run of 0ec253f). The ``head_freq`` suite
checks the unit against a port-level model of the timing loops, a reference of the shots and
its own assertions, not against the bit-true model, and eleven of its twelve runs pass (see
Failing tests). The ``top4`` tests of the feature were run on 0ec253f with the runner's seeds,
where ``hf_cold_dropout``, ``hf_rate_step_1``, ``hf_rate_step_3``, ``hf_rate_step_4``,
``hf_reset_core`` and ``hf_regs`` passed. With the present reset value of ``HF_PULL`` and
shots of ``shot_results`` windows per member, ``hf_pull_regs``, ``settle_4x_aided``, seven
of the nine ``hf_phasor`` cold starts and the ``aided_cal`` runs of the calibration sequencer
were run, and the other ``hf_*`` tests were not run again. The failing ones are listed under
Failing tests.
The rate-step tests ``hf_rate_step_5`` to ``hf_rate_step_7`` fail as listed.

The inter-track crosstalk canceller of ``nrc_rdc4`` is specified (interface specification,
section Beam window, and the document *Inter-track crosstalk canceller*) and built into every
beam of ``nrc_rdc4``, with its register decode and the calibration sequencer's ownership of its
enables. Its unit tests check the filter with fixed and with adapting taps, the tap update and
leakage, the pass-through cases, the shared error and the clear by a neighbour swap. The
expected values of the older tests are written in the testbench by the author of the RTL.
The ``model`` tests compare every output in every cycle (z, its defect flag, the tick, the
shared error, the status and every tap) with the bit-true model of the canceller, which is
written from the unit document alone. The unit testbench is built with 5 taps (suite ``xtc``)
and also with 3 and 7 taps (suites ``xtc_taps3`` and ``xtc_taps7``), and the model runs at
the tap count of the build. The model and the RTL agree on the 19 seeded runs with 5 taps and
the 5 runs at each other size. The model takes the outputs of the two reference
interpolators as its input, and the testbench builds them from ``nrc_interp`` with the
reference path of the unit document, so the interpolator itself is checked only by its own
unit tests and at the top level. Other tap counts are tested on the unit alone. ``nrc_rdc4``
is built with 5 taps, and the register model, the core model and every top-level test use
that count only.
Restores under own defect holds, a neighbour leaving, changing mode and rejoining, its lock,
defect flags and swaps, flushes under traffic, own settling holds and tap writes that meet
updates are checked. At the top level the bit-true replay of ``nrc_rdc4`` covers the canceller
through the core model. The RTL figures of the canceller are measured by ``make xtalk-rtl``.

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
   * - reset schedule of the phasor pull-in under crosstalk
     - A shot takes ``shot_results`` windows of every member, and the reset value of
       ``HF_PULL`` (0x0701_3653) takes one window of 128 strobes per member, so that three
       shots end by bit 490 of the count and an aided calibration run meets the 640 bits of
       steps 1 to 3 with any number of beams. With four members a shot now sums half the
       crossings that the earlier reset value (four window results of 256 strobes,
       0x0804_3653) summed. In the floating-point study of the document *Head frequency*
       (four members, seeds 1 to 10, 15 to 26 dB, 4x and 8x) H lands within the window on
       57 of 80 seeds against 65 before. Four tests that passed with the earlier reset value
       fail with the present one: ``top4/hf_phasor_4x_plus2_xtalk``,
       ``top4/hf_rate_step_1``, ``top4/hf_cold_dropout`` and
       ``model/test_pull_in_reset_values_bring_h_within_the_window_by_bit_800``, every one
       under crosstalk (see Failing tests). Two other schedules of 128-strobe windows did
       worse in the study (53 and 50 of 80), and three shots of 256-strobe windows cannot
       end within the budget.
   * - release of the core reset
     - The core reset reaches the units through a branch and a leaf stage (``nrc_rst_stage``).
       ``make synth`` times recovery at WC and removal at BC on the nets from the reset
       synchronizer to the branch stages and from these to the leaves, which drive a few
       stage flops each, but without wires, because nothing is placed. It also times the
       flops of the three kinds of leaf that feed no submodule (the beam's own logic, the
       NCO and the bus receiver, a few tens of flops each) on their unbuffered nets. The net
       from any other leaf into its unit is timed in that unit's layout (``make pnr``), from
       the reset port constrained as the output of the stage flop. ``nrc_viterbi`` and
       ``nrc_sova`` are laid out whole for this, the latter with a path memory of depth 16.
       In simulation a stage's output is gated with its
       parent, which the netlist does not contain, because an RTL flop sees only the edge of
       its clear and a stage that starts released from random state would otherwise stay so
       until the first clock.
   * - good bits erased after a lock loss at 8x
     - With the third error test of the reacquisition flag, ``top/lock_loss_step_8x`` erases
       169 good bits after its span has closed (bits 7,979 to 16,000), against 59 before.
       They are erasures, not errors, and the test does not judge them. The count of
       moderate errors leaves both numbers unchanged.
   * - good bits erased on a locked beam at 8x
     - In ``top4/reacq_step_8x`` on the channel ``top4_reacq_early_step_8x`` (seed 2, 26 dB,
       no crosstalk) six of the newest 32 strobes of beam 1 are large at strobe 3,077, long
       before the step, while the beam is locked. The span erases 904 strobes up to the next
       mark. Locked beams of that case reach 3 to 6 large strobes on seeds 2 to 4, so the
       count of large errors has no margin at 8x on ``nrc_rdc4``. No test judges erasures
       before the step.
   * - wrong bits before the step in the lock-loss and rate-step tests
     - The lock-loss and rate-step tests of ``nrc_rdc4`` count unerased wrong bits only
       from the step or the forced loss on. A trial check that also counted them from each
       beam's first frame to the step, skipping frames with the slip, unsynchronized or
       truncated flag, was run on the 25 lock-loss and rate-step tests of ``top4`` and is not
       in the testbench. It found bursts of 28 to 111 wrong bits in unflagged frames of the
       cold start in ``hf_lock_loss_step_seed2`` and ``hf_lock_loss_jump`` (beam 1),
       ``hf_rate_step_1`` (beam 3), ``hf_rate_step_6`` (beam 0), ``hf_rstep_small_up``
       (beam 2) and ``hf_rstep_up_noaid`` (beam 1), all tests that fail on other checks. Only
       the bursts of ``hf_lock_loss_step_seed2`` are traced (a beam entering ``TRACK`` off
       frequency after the aided load). The check also fired on 1 to 17 isolated errors per
       beam in about 20,000 bits under crosstalk at -16 dB, at most 6 in one frame and 15
       in one frame of ``hf_rate_step_7``, which is the error rate of the channel there, so
       it failed five passing tests (``lock_loss_jump4``, ``lock_loss_step4``,
       ``lock_loss_step4_seed2``, ``hf_rate_step_2``, ``hf_rstep_mark``). It must tell a
       slipped frame from that error rate before it is added.
   * - phase error test of the reacquisition flag
     - The test has a fixed limit of a quarter bit and is on at any ``reacq_level`` but 0
       while the long mean magnitude of the phase error is under an eighth of a bit. In the
       bit-true replay of ``acq_8x_plus2`` at 15 dB (``+snr_db=15 +seed=22``, 8x, reset bank,
       no crosstalk) with ``reacq_level`` 34 one beam reached the limit on a single crossing
       of 0.44 bit and would open a span up to the next mark. Under crosstalk the long mean
       keeps the test off, so a beam with neighbours at -16 dB has no slip test beyond the
       four error tests.
   * - error tests of the reacquisition flag on an outer beam
     - Beams 0 and 3 of ``nrc_rdc4`` each read one neighbour that no beam reads, and the
       canceller cannot remove it. In the bit-true replay of ``top4/hf_rate_step_2`` the
       error average of these beams while locked stands at 24 in units of ``reacq_level``
       and peaks at 37 and 40, against 13.6 and 21 on the inner beams, so at level 32 their
       spans reopen after most marks and erase 84 % and 97 % of their good bits. After a
       -2 % step the average of a mistimed outer beam stays within those peaks for about
       150 bits, while its first wrong bit comes 26 bits after the step. A working level of
       1.5 times the beam's own long mean error plus an eighth of ``reacq_level`` (7f9b256,
       taken back by ea1cc15) let beam 3 realign 2,766 bits after the step, but it left 39
       wrong bits unerased on beam 0 from bit 18,026 to 18,134. No level on the average
       both keeps a locked outer beam free of spans and opens its span in time, and the
       phase error test is off under crosstalk. That working level together with a common
       step of the head, in which ``error_high`` of two beams in phase lock within 127
       cycles opens the span of every beam in phase lock (76f44d7 and 39c42fb, taken back),
       erased every wrong bit after the step in ``hf_rate_step_2``, ``hf_rate_step_5`` and
       ``hf_rate_step_6`` and made ``hf_rate_step_2`` pass, with every beam realigned 2,744
       to 2,915 bits after the step and the bit-true replay in agreement. It was not kept,
       because ``hf_rate_step_5`` to ``hf_rate_step_7`` still fail. In
       ``hf_rate_step_6`` beam 0 then never realigned, beam 3 realigned 5,380 bits after
       the step and beams 1 and 2 7,580 and 6,888 bits after it, and beam 0 was not
       traced. Taking the evidence only from beams that hold H confirmed left 27 and 132
       wrong bits unerased on beams 0 and 3 of ``hf_rate_step_6``, where no beam is aided.
       A locked outer beam therefore loses most
       of its frames to erasure once the level is written, and the unerased bits after a
       rate step are erased only because the outer beams are then mostly inside a span,
       which holds in the runs listed but is not shown in general.
   * - several carry chains in one stage of ``nrc_fe_ctrl``
     - The amplitude measures (``amp_q``, ``amp_avg_q``) take a difference, its magnitude
       and a saturation in one cycle, and the one-pole averages (``short_q``,
       ``short_avg_q``, ``short_level_q``) a difference and a sum. The unit meets 600 MHz
       in its layout with +145.4 ps at WC. Whether its worst path runs through these
       stages, and what they leave in a placed beam, has not been looked at.
   * - bits after a rate step before the loop leaves ``TRACK``
     - A common rate step of 1 % drives the phase error of a loop in ``TRACK`` past the
       detector's margin about 30 to 60 bits after the step, before the lock counter or the
       window clamp acts. Those bits are erased only by the reacquisition flag of the beam. At the reset ``reacq_level`` of 0 the bit-true model of
       ``nrc_rdc4`` left unerased errors on every beam in the first 100 bits after a step from
       -0.5 % to +0.5 %, with aiding as without it. With ``reacq_level`` 34 and ``guard_pre``
       63 the loop of every beam of ``top4/reacq_step_4x`` slips about 30 to 60 bits after a
       step from +0.5 % to -1.0 %, and the phase error test opens the span 16 to 45 bits after
       the step on 35 of the 36 beams of channel seeds 5 to 13 (bit-true replay), at most 13
       bits after the first wrong bit where there is one. The 36th beam slipped without a wrong
       bit. The suite runs the step on channel seeds 7 and 12, on runs drawn uniformly from 3
       to 9 bits at 4x (seeds 4 and 6, and seed 2 aided) and at 8x with the step at bit 7,000
       (seed 1) on ``nrc_rdc4``, and on the uniform-run channel of ``nrc_rdc1`` (seeds 5 and
       10), and none leaves an unerased error. Beyond these cases the rule is not shown, and it
       can fail under crosstalk, where the phase error test is off, and within about 140 to
       180 crossings of a lock, before the test turns on.
   * - aiding not turned on by the calibration sequencer
     - The plan has the sequencer of ``nrc_rdc4`` turn aiding on as a run starts. With the
       shared pull-in as built this made every cold start under the sequencer fail: the
       ``cal_*`` tests of ``nrc_rdc4`` (no crosstalk) failed the phase step on every beam,
       and the ``hf_cold`` tests fail. The sequencer therefore leaves ``HF_CTRL.aid_en`` to
       firmware, which may set it before a run, and the ``cal_*`` tests pass again. Aided
       runs on a clean head now meet the acquisition budget with one to four masked beams
       (``top4/aided_cal_*``), but the aided cold starts under crosstalk still fail (the
       ``hf_cold`` tests). The figure of HF-01 stays missed until the shared pull-in locks on
       frequency under crosstalk.
   * - a wrong first shot of the phasor pull-in
     - At the reset value of ``HF_PULL`` the first shot sums one window of 128 strobes of
       each member over blocks of 8 strobes. Under crosstalk at 15 to 19 dB its angle can carry S to an edge of the
       pull-in range, as at every point from 15 to 19 dB of ``make xtalk``. The later shots,
       whose blocks of 32 and 64 strobes see an offset without ambiguity only within about
       1.6 % and 0.8 %, then leave H at the edge, and it is held there until the aided limit
       drops it. Without the limit at the edge a wrong first shot restarts S from the
       nominal period instead, which fails in the same way at an offset of 2 %.
   * - a beam that rejoins the shared set with a window result in the same cycle
     - The loop follows S from the cycle after it rejoins, so a window result of its own
       run-length detector in the rejoining cycle moves the beam's own integrator, and it can
       take the beam out of ``PULL_IN`` on its own lock test. This was found by reading the design and has not
       been run. The outcome is stated in the document *Head frequency*.
   * - head frequency proof at two beams
     - ``head_freq`` runs on a unit of two beams. At four beams the induction step did not
       end within 300 s at depths 6 and 8 and fails at depth 4, and ``abc pdr`` did not end
       within 600 s, so the round-robin pick over
       four beams and the first-confirmation priority among four beams are checked only by
       the concurrent assertions bound into the ``nrc_rdc4`` testbench. The angle of a shot
       and the value of its move of S are not properties of the proof at any size. The unit
       testbench checks them against its reference of the shots.
   * - shared pull-in exit of the timing loop in simulation
     - The bound from the move of the last shot while a beam is a member to its exit from
       ``PULL_IN`` is proved on one timing loop and the head frequency unit, but it has no
       concurrent form across the two units. The exit is first reached at step 42 of the
       reach task, beyond the base case of 12 steps, so a change that only delays the exit
       makes the proof undecided rather than giving a trace.
   * - age of the canceller's reference samples after a neighbour's swap
     - A neighbour's swap holds the taps at zero for its settling span (``PEQ_CFG.settle_span``,
       128 cycles after reset), after which they adapt from zero. A reference sample waits in
       the reference line (up to 21 strobes) and then in the error pairing store until its
       error is formed, so at 8x, where a strobe comes every second cycle, a reference sample
       made before the swap may still enter a tap update after a short settling span ends.
       This was found by reading the design and has not been run.
   * - entry into ``TRACK`` under crosstalk
     - The entry threshold of 160 that the crosstalk channel needs at 15 dB passes 62 to
       64 % of the errors of an unlocked loop, so the counter hardly falls, and a loop can
       enter ``TRACK`` on a slightly wrong frequency after ``PULL_IN``. At 15 dB a
       locked loop in ``ACQUIRE`` passes 67 %, so no threshold separates the two there.
       A test on the sum of several errors does not separate them either, because the
       errors of a locked loop under crosstalk spread over nearly the whole bit. With the
       settle test on at its reset block and threshold, noise no longer enters ``TRACK``
       (``model/test_noise_does_not_enter_track_with_the_crosstalk_settings`` passes). The
       crosstalk settings of ``dv/model/xtalk.py`` now include the settle test.
   * - shared pull-in of the head frequency under crosstalk
     - In the floating-point study the shared pull-in of the run-length detector locked the
       provisional H 2 % off (median of the worst beam) and up to 4.9 % off at 15 dB, because
       one window passes its lock test by chance and its mean under crosstalk follows only a
       fraction of the drift. The unit now uses the phasor pull-in in shots. At the reset
       value of ``HF_PULL`` (one window of 128 strobes per member) the study makes H
       provisional near bit 384, within the window on 10 and 8 of 10 seeds at 26 dB (4x and
       8x) and on 5 and 4 of 10 at 15 dB. Windows of 256 strobes, which end the shots too
       late for the calibration budget, brought it within the window on 10 and 10 at 26 dB
       and 7 and 4 at 15 dB (document *Head frequency*, section Field choice). With H on frequency the settle test at its reset values kept
       6 of 8 beams at 15 dB out of ``TRACK`` for 20,000 bits in the earlier study, and with
       the test off they entered and slipped up to 41 times.
   * - slips in a long acquisition
     - ``make xtalk`` and the floating-point side of ``make xtalk-rtl`` start the error
       count at bit 6,000 or 2,000 bits after frequency lock, not after entry into ``TRACK``,
       and ``float_rx.count_errors`` finds a slip only where a new alignment fits the next
       256 bits. A loop that still slips every 100 bits
       in ``ACQUIRE`` when the count starts therefore adds wrong bits but no slip and no exit.
       The inner beam with the canceller at 18 dB in ``make xtalk`` slipped 5 times inside
       its count that way, and 269 of its 292 errors lie there (RTL accuracy document, section
       Inner beam at 18 dB in make xtalk). The slip figures of the floating-point receiver
       are therefore lower bounds.
   * - pull-in under crosstalk
     - With each neighbour at -16 dB the frequency detector ends ``PULL_IN`` far from the bit
       rate, 0.23 to 1.76 % off on the four beams of ``top4/xtc_converge`` at 26 dB and
       3.3 % off on the inner beam at 18 dB in the floating-point receiver. The window means
       stay small while the loop is far off. With ``fd_lock_thr`` 64 beam 1 still left
       ``PULL_IN`` 1.58 % off, so its last window read less than 0.2 %. The acquisition gains
       then slip under the crosstalk, and the lock counter can enter ``TRACK`` on a wrong
       frequency that the ``TRACK`` gains do not pull in.
   * - length of a reacquisition span
     - A span ends only when the framer accepts a mark after the loops lock, so it lasts
       about a frame after lock returns (``top/fade_slow_plus2``: lock at bit 13,430, mark
       accepted at about bit 14,450), and a channel whose marks cannot be read keeps it open.
       The plan asked for a span bounded by the miss limit. A span opened by the error level
       while the framer searches or has lost sync lasts a few cycles and opens again while
       the error stays high.
   * - ``TRACK`` gains for the crosstalk channel
     - The settings of the timing unit halve the proportional gain in ``TRACK`` (shifts 6
       and 14), which removed slips of the floating-point loop in ``TRACK`` at 15.5 and
       16 dB in 1.2x10^5 bits. The plan keeps the loop's gains, and these are register
       values, not a design change.
   * - register model of the APB unit testbench
     - The model in ``dv/unit/apb`` was typed before ``TIM_TRACK`` and the canceller registers
       existed. It treats offset 0x04C as unmapped, its random traffic almost never draws
       that address, and the canceller ports of the register bank are tied to zero there. The
       access rules of these registers, their ownership by the calibration sequencer
       included, are therefore checked only at the top level (``top4/xtc_regs4``,
       ``top4/audit_cal_writes`` and the reset tests).
   * - tap write on a restore edge
     - ``top4/audit_tap_restore`` cannot place a write on the restore edge, because the
       defect rises 20 to 29 cycles after the dropout and writes are at least 8 core cycles
       apart. It repeats short dropouts until one write lands there, which took 3 dropouts
       at the runner's seed and 5 and 6 at seeds 3 and 7. A change of the bus or defect
       timing can leave it without such a write in its 40 dropouts, and it then fails.
   * - edges of a swap's clear in ``top4/audit_clear_edges``
     - The clear of a neighbour's taps starts about 8 core cycles after the ``PEQ_SWAP`` write,
       sooner than the next write can reach the core, and with a fixed settling span its end
       keeps one phase to the bus clock at a ratio of 1.3. The test therefore changes the
       cutoff code with every swap and draws the AFE latency (8 to 40 cycles) and the settling
       span (40 to 72 cycles) at random. A write then lands on a given edge in roughly one
       trial in 15. The runner's seed and seeds 3 and 7 needed 28, 32 and 47 trials. The test
       fails when 120 trials leave an edge without a write.
   * - resets at power-on of the ``nrc_rdc4`` testbench
     - ``power_on`` holds both resets high for the first 555 ps and only then drives them low,
       so a bus clock faster than the core clock can clock the APB bridge from its random
       initial state with its assertions enabled. ``top4/audit_clear_edges`` with
       ``+pclk_ratio=0.37`` failed ``a_req_after_flush`` at 468 ps at seeds 59,516 and 11, and
       ran past that point at seeds 1, 3 and 7. It now runs at a ratio of 1.3, where the first
       bus clock edge comes after the resets fall. ``top4/audit_tap_restore`` runs at 0.37
       through the same ``power_on`` and depends on its seed in the same way.
   * - frequency lock on noise
     - Lock needs a clean closing window and three clean windows of the four before it, and a
       clean window has at most 24 used crossings per 64 bits. ``top/noise_only`` and
       ``top/noise_only_8x`` (about 60 crossings per window through the testbench's AFE model)
       never lock or find a sync, and wide-band noise on the bit-true chain (63 crossings) gave
       no clean window in 183. Noise shaped by the pre-equalizer of the acquisition tests has
       about 19 crossings per window and passes the count test. The bit-true chain locked on it
       after about 780 bits with a test of four clean windows in a row, and the present test,
       which locks whenever that one does, locks on it no later. On noise the frequency
       register stays inside the pull-in range of 3.125 %, and a step out of it restarts the
       pull-in from the nominal period. Noise below the no-signal level is held as silence.
   * - acquisition margin
     - Frequency lock needs at least four 64-bit windows, so it takes at least 256 bits, and phase
       lock follows by 150 to 350 bits. On the bit-true chain (20 dB, +-2 %, 40 runs each) the
       worst phase lock is at bit 744 at 4x and 746 at 8x, against the budget of 820. A replay of
       RTL traces at 8x and 26 dB gave one run of twelve at 839 bits. At 8x the lock test now
       allows twice the window mean of 4x, because the noise of the 8x lanes spread the means
       past the reset ``fd_lock_thr`` and held frequency lock back by several windows. Under
       the sequencer at 8x and 26 dB with every track at +1.14 % (the stimulus of
       ``top4/acq_cal_phase_8x``), seeds 1 to 200 on the max-entropic channel and seeds 1 to 100
       on run lengths drawn uniformly from 3 to 9 bits were run, each at an AFE latency of 10
       plus the seed modulo 15, through the top4 testbench of ``dv/run_tests.py`` built without
       coverage. One run of each fails a beam at the phase step (seed 185 and uniform seed 46),
       and with seeds 286 and 147 they are the failing tests listed above. The frequency step
       ends at bit 276, 344, 411 or 513 of the count in 127, 48, 23 and 2 of the max-entropic
       runs, and at bit 276, 344 or 411 in 41, 53 and 6 of the uniform runs. In the passing
       runs the last beam is first seen in phase lock by bit 816 on the max-entropic channel
       (seed 155, the poll before at bit 803) and by bit 756 on uniform run lengths, so the
       margin to the budget can be a few bits. The bit-true replay agrees in every run.
       The bit-true replay traces seeds 147 and 286. On seed 147 one falling crossing of beam 0 lies
       2.2 samples early, one of its two residuals wraps by a whole period, and the window
       that declares frequency lock passes with a mean moved by that period, so ``ACQUIRE``
       starts 0.68 % off against 0.13 %. On both seeds the offset loop locks on its first
       updates with tracker readings biased by the data, because the peak tracker decays
       between short runs of one polarity. The offset code stands 12 (seed 286, beam 2) and
       -18 (seed 147, beam 0) codes from its settled value, the DC error parts rising and
       falling crossings by 1 to 1.8 samples, and a third of the errors of the locked loop
       fail ``ph_lock_thr``, so the lock count climbs slowly. In the bit-true model two
       changes bring both seeds to phase lock by bits 550 and 428 and keep seeds 1 to 20 of
       both channels passing: residuals of 3/8 of a period or more kept out of the window sum,
       and lock tests that judge each error less a running half difference of the rising and
       falling errors. They are not in the design. With the first alone in the RTL and both
       models, the four seeds listed above still failed (uniform seed 147 with phase lock at
       bit 1,032), and ``top4/lock_loss_jump4``, ``top4/lock_loss_step4`` and
       ``top4/xtalk_acq_8x_minus2_26db``, which run the crosstalk timing settings, failed
       with slips or 405 errors in 3,184 bits on one beam, so it was not taken in. The
       second was built alone in the RTL and the bit-true model and taken back out. Its entry
       test judged each error less a bias, the sum of half the difference of each judged error
       from the last one of the other direction, held within 0.75 sample, and the exit test
       judged the raw error. The RTL matched the model in the timing unit suite and in the
       top4 runs. In the bit-true replays of the listed seeds the failing beam entered
       ``TRACK`` 156 bits after ``ACQUIRE`` instead of 514 (seeds 286 and 185), 509 instead of
       883 (uniform seed 147) and 563 instead of 774 (uniform seed 46). On the last two
       ``ACQUIRE`` starts 0.68 % off and the loop slips before it settles. In the RTL all eight
       seeds of ``top4/acq_cal_phase_8x`` in the suite passed, with the last beam first seen in
       phase lock by bit 816 of the count (uniform seed 46, 762 on uniform seed 147), so the
       margin to 820 stayed a few bits. With the crosstalk settings
       ``top4/xtalk_acq_8x_minus2_26db`` failed: beam 0 entered ``TRACK`` at bit 578 while
       0.165 % off (at bit 526 within 0.021 % without the bias), slipped three times and left
       ``TRACK``. ``top4/lock_loss_step4`` failed as well, because beam 1 did not realign on
       the mark grid after its relock. The bias also takes up part of the alternation of the errors of a loop
       that is not yet on frequency, so the entry test passes such a loop more often under
       crosstalk. A bias taken from differences of the raw errors wrapped at half a period and
       came out at about half the offset, and without the bound it followed a slipping loop
       to 1.28 samples and let it back into ``TRACK`` on the stimulus of the timing unit test
       ``track_exit``. The
       likely cause, not traced, is that the residuals of jittered crossings under crosstalk
       often lie past 3/8 of a period, and leaving them out biases the window mean. A lower
       offset acquisition gain fixes the two seeds but leaves about 20 codes of a real input
       offset at lock.
       An offset gear was built in the RTL, the bit-true model and the floating-point
       receiver and taken back out. The offset loop locks after four acquisition updates,
       about 32 bits after the first, on tracker readings that the data bias (a run of three
       bits reaches about 0.84 of the full level, and the tracker of a polarity that saw only
       short runs lately decays towards it). In the traced runs the code locks 11 to 18 codes
       from its settled value and needs about 1,000 bits at the tracking shift to walk off.
       With the locked loop at the acquisition shift plus 2 for 16 updates, plus 3 for 16 and
       plus 4 for 32 before the tracking shift, the four listed seeds saw their last beam in
       phase lock by bits 526, 526, 546 and 533 of the count, and the bit-true replay agreed.
       Eighteen further seeds of ``top4/acq_cal_phase_8x`` (uniform seed 809 was not run to
       its end), ``top4/acq_cal_8x`` and the fifteen ``top/acq_cal_8x_*`` runs passed.
       ``top4/hf_reset_core``, which passes without the gear, failed with 2 of 15 frames of
       beam 3 not matching their source after the core reset, so the gear is not in the
       design. Its cause was not traced.
       Minimum run two and 16 dB were not measured with this detector.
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
       first bus cycle ended with OKAY in 11 to 48 of 56 cases in the tests of the bridge and
       receiver alone (``apb/release_access_slow_*``), and in 8 of 26 in
       ``top/reset_release_slow`` and ``top4/reset_release4_slow``, where the core reset
       passes its two stages as well. With ``pclk_i`` at 0.3 to 2 times the core clock period
       it always ended with PSLVERR, and the first OKAY came 1 to 16 bus cycles after the
       release (16 in ``top/reset_release_fast`` and ``top4/reset_release4_fast``, 4 in
       ``top/reset_release_near``), inside the bound of 8 ``clk_i`` plus 3 ``pclk_i`` cycles.
       Firmware must expect PSLVERR in that span and repeat the access.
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
       until the next datapath clear. The flag rises at seven eighths of ``fade_level`` (an
       average of 392) and falls only below three quarters of it (336), and a locked beam at 8x and 26 dB with the
       pass-through bank averages about 346, so there a lasting level drop that sets the
       flag keeps it for longer. In the bit-true model closed through a plain VGA and ADC
       (``dv/model/afe_loop.py``), steps of -3 and -6 dB at 26 dB erased 193 to 598 bits
       around the step against 0 to 598 before the exit level, and none from 2,000 bits
       after the step. In the model closed through a plain
       VGA and ADC the entry level erased no bit of ``top_level_step.json`` at 26 dB without
       its step (seed 1), as before.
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
     - Every top-level read except ``acq20_*``, ``fade_slow_20db_8x`` and ``fade_8x_20db`` runs
       with the pass-through reset bank and cutoff code 8 (``+designed_bank=1`` loads a designed
       bank instead). At 8x that bank keeps every second ADC sample unfiltered, so the phase
       detector sees the noise of the whole AFE band, whose corner at code 8 is twice the 8x bit
       rate. At 20 dB more than half of the residuals of most pull-in windows then lie off the
       grid, and few windows are clean. This is why the slow fade at 8x and 20 dB delivered no
       frame. The runs of this entry were made with a lock test of four clean windows in a row
       and have not been repeated with the present one. The ``acquire`` test at 20 dB and 8x gave
       no frame in 8,000 bits in 6 runs (seeds 11 to 13, +-2 %). The beam model closed through
       ``afe_loop.run``, with the testbench's one-pole low-pass added, gave 33 clean windows of
       112 over three seeds, no frequency lock within 3,000 bits in 10 runs at +-2 %, and none
       on the seeds of the fade runs (93452 and 1111 at -1 %, 93452 at 0 %) without the fade.
       The same bank is also slow at 4x and 20 dB and at 8x and 23 dB. There the model reached
       phase lock at bits 602 to 2,419 and 755 to 2,444 (10 runs each), and ``acquire`` found
       its first sync at bit 3,512 (4x, 20 dB, seed 12, -2 %) and at bit 3,619 (8x, 23 dB, seed
       13, +2 %). With the bank that ``dv/model/preeq_bank.py`` designs for the channel, the
       model reached phase lock at bits 452 to 815 in 40 runs at 20 and 23 dB, 4x and 8x, +-2 %,
       and at bits 457 to 489 on the three fade seeds. No RTL change was made. Firmware must
       load a bank designed for the channel before it enables a beam, as the start-up sequence
       of the interface specification gives. The pass-through bank suits only the nominal SNR.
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
     - At minimum run 2 the test pattern holds 14 bits of runs of two (generator bits
       0101010), whose amplitude on the model channel (Gaussian response, PW50 2.5 bits)
       comes close to the dropout depth. In ``top/qmon_pattern_run2`` the short level falls
       below the depth for at most 3 cycles in a row, one short of the wait of the dropout
       test at 4x, so ``defect_o`` stays low and the window reads valid. With so small a
       margin, a monitor window on the test pattern at minimum run 2 on such a channel can
       still read invalid with no defect on the disc.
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
   * - realignment after a rate step or jump
     - Some ``top4/reacq_*`` runs realign later than the lock loss tests allow, or never
       within the run. In ``top4/reacq_step_4x`` at seed 2 beam 2 stays erased to the end of
       its channel. The ``reacq_*`` tests print the realignment and do not judge it, because
       their rule is that every bit up to the end of the span is correct or erased. No cause
       has been traced.
   * - late errors with the crosstalk lock settings
     - With the timing settings for the crosstalk channel (``+xtalk_lock=1``) on a channel
       without crosstalk, ``top4/reacq_step_8x`` leaves 9 unerased errors on beam 1 near bit
       14,365, about 5,000 bits after its step and after the span closed. No test judges this
       case and no cause has been traced.
   * - one wrong bit on a clean 4x read
     - A closed-loop run of the bit-true model of one beam of ``nrc_rdc4`` (noise-free model
       channel, 4x, +1.38 %, channel seed 19, reset settings, AFE codes delayed by 10 cycles)
       delivered one unerased wrong bit in the last full frame before a mode change to 8x was
       requested, with ``LMS.lms_en`` 1 and 0 alike. The cause has not been traced and no RTL
       test reproduces it.
   * - dropout whose level sits away from the centre
     - The dropout measure takes the smaller deviation about the tracked centre and about its
       slow average, and a dropout whose own level sits 10 LSB or more from the old centre
       reads as signal about both until the trackers converge on it. In the bit-true model with
       the testbench AFE at 4x and 20 to 32 dB, a dropout to 10 % whose level sits 10 LSB above
       the centre was flagged up to 58 cycles after t0 (at 32 dB), and one 20 LSB below it 125 cycles
       after t0 at 20 dB or with the flag low for 7 or 8 cycles at 26 to 32 dB. The detection
       delay of the specification covers the model channel, whose dropouts keep the centre.
   * - dropout test on a weak track
     - The relative dropout test sets the flag only after a fall has stayed below the depth
       for two channel bits. On a track 6 dB weaker at 20 dB, 14 dB above the noise, a
       stretch of short runs with the noise pulled the short level below the depth for 2
       cycles at 4x and 4 cycles at 8x in the two cases traced, long after the smoothed level
       had settled. A longer dip of the same kind would still hold the loops a second time
       after a genuine 6 dB fall. ``make level-steps`` (falls of the signal alone at 20 dB,
       code latency 16, seeds 1 to 60 at 4x and 8x on both run distributions) gives no
       repeated hold in 240 falls, and rises of 6 dB at 20 and 32 dB gave none over seeds 1
       to 15. ``dv/model/drop_sweep.py --level-step -6`` (testbench AFE, code latency 16, 4x
       and 8x, both run distributions) gives no repeated hold and no off-track hold in 240
       falls at 20 and 23 dB (seeds 1 to 30) and 120 falls at 26 and 32 dB (seeds 1 to 15).
       The wait costs margin in the detection delay. In the same model, over 1,920 dropouts
       to 10 % with a sharp edge at 4x and 20 dB (onset 0, four start phases, offsets 0 and
       ±2 %, both run distributions), 5 are flagged later than t0 + 32, the worst at t0 + 35.
       The ``drop_edge`` tests above reproduce four of them, and the RTL flags the fifth (seed
       12, uniform runs, -2 %) at t0 + 32, one cycle before the model. At code latency 16 one of 320
       is flagged at t0 + 35, and with an onset of 1 bit one of 768 at t0 + 33. None is late
       with onsets of 2 and 4 bits, at 21 to 32 dB (1,280 dropouts, worst t0 + 31) or at 8x
       and 20 dB (832 dropouts, worst t0 + 55 of 64).
       No other confirmation studied in the same model meets both rules. The dip of
       ``top_level_drop_model_20db`` (seed 25) lies below the depth for 4 cycles in a row, down
       to 21 steps below it, and within 24 steps of it for 8 cycles. A dropout to 10 % at 4x and
       20 dB can instead sit within 1 step of the depth without passing it for 12 cycles
       (uniform runs, seed 2, -2 %), or pass it and rise back above it for 8 cycles (seed 8,
       phase 0.75, -2 %). A wait that counts the cycles within 24 steps of the depth, five
       channel bits of them with at least one below the depth, and that sets the flag at once
       28 steps below the depth, gave no repeated hold in the 240 falls of ``make level-steps``
       and none in 81 falls of ``drop_sweep.py --level-step -6`` at 20 dB. Over 3,072 dropouts
       of the sweep above on seeds 1 to 16 it flagged one dropout late in each of 4 runs of
       eight (worst t0 + 35), and over 320 at 8x the worst was t0 + 55 of 64. Without the need
       to pass the depth, the same wait flagged every dropout of the first 262 runs by t0 + 32,
       but ``make level-steps`` then gave a second hold 140 bits after the first at 8x
       (max-entropic runs, seed 38).
