from bittrue.calseq import BeamStatus, CalConfig, CalInputs, Calseq, LoopEnable


def acquisition_run(cycles, cfg, lock_from):
    model = Calseq()
    outputs = []
    for t in range(cycles):
        status = BeamStatus(gain_lock=int(t >= lock_from["gain"]), offset_lock=1, freq_lock=1,
                            phase_lock=0)
        inputs = CalInputs(start=int(t == 0), acquire=1, beam_mask=1, cfg=cfg, status=[status])
        outputs.append(model.step(inputs))
    return outputs


def test_acquisition_steps_and_timeout():
    # 4x, so a bit is 2 cycles; the shared count starts at 0 in cycle 5 and the phase step
    # times out once it reads 4 + 1 + 1 + 5 = 11 bits
    cfg = CalConfig(tmo_gain=4, tmo_offset=1, tmo_freq=1, tmo_phase=5)
    out = acquisition_run(32, cfg, {"gain": 8})

    # flush 1 to 4, gain step 5 to 8, offset 9, frequency 10, phase 11 to 27, LMS 28, beam
    # scan 29
    steps = [out[t].step for t in range(31)]
    assert steps == [0] + [1] * 8 + [2, 3] + [4] * 17 + [5, 5, 0]
    assert [out[t].busy for t in (0, 1, 28, 29, 30)] == [0, 1, 1, 1, 0]
    assert out[30].done == 1 and out[30].fail == 1 and out[30].failed_beams == 1
    assert out[30].results[0].failed_step == 4 and out[30].results[0].valid == 0
    assert out[28].failed_beams == 1 and out[27].failed_beams == 0

    assert [out[t].beam_enable[0] for t in range(7)] == [1, 0, 0, 0, 0, 1, 1]
    loops = [(out[t].loop_enable[0].offset, out[t].loop_enable[0].lms) for t in (8, 9, 27, 28)]
    assert loops == [(0, 0), (1, 0), (1, 0), (1, 1)]
    # every loop is off in the flush, and gain and timing come on with step 1
    assert all(vars(out[t].loop_enable[0]) == vars(LoopEnable(0, 0, 0, 0, 0)) for t in range(1, 5))
    assert out[5].loop_enable[0].gain == 1 and out[5].loop_enable[0].timing == 1


def test_acquisition_step_entered_past_its_sum_times_out_at_once():
    # the gain step uses its 2 bits (cycles 5 to 9) and fails nobody; offset lock passes steps
    # 1 and 2 in 10, frequency lock step 3 in 11, and the phase step entered in 12 finds the
    # count at floor(7 / 2) = 3 = 2 + 0 + 0 + 1, so the beam fails with step 4
    cfg = CalConfig(tmo_gain=2, tmo_offset=0, tmo_freq=0, tmo_phase=1)
    out = acquisition_run(17, cfg, {"gain": 40})
    assert [o.step for o in out[:16]] == [0] + [1] * 9 + [2, 3, 4, 5, 5, 0]
    assert out[12].failed_beams == 0 and out[13].failed_beams == 1
    assert out[15].results[0].failed_step == 4 and out[15].failed_beams == 1


def locked_run(cycles, cfg, status_of):
    model = Calseq()
    return [model.step(CalInputs(start=int(t == 0), acquire=1, beam_mask=1, cfg=cfg,
                                 status=[status_of(t)]))
            for t in range(cycles)]


def test_late_frequency_lock_passes_with_phase_lock():
    # steps 1 and 2 pass in 5 and 6, the frequency step times out in 17 without a failure,
    # frequency lock in 30 passes step 3, phase lock in 34 ends step 4 and sync in 36 step 5
    cfg = CalConfig(tmo_gain=2, tmo_offset=2, tmo_freq=2, tmo_phase=20, tmo_lms=4)
    out = locked_run(40, cfg, lambda t: BeamStatus(
        gain_lock=1, offset_lock=1, freq_lock=int(t >= 30), phase_lock=int(t >= 34),
        sync_locked=int(t >= 36)))
    assert [out[t].step for t in (5, 6, 7, 17, 18, 34, 35, 36, 37, 38)] == [1, 2, 3, 3, 4, 4, 5,
                                                                              5, 5, 0]
    assert all(o.failed_beams == 0 for o in out)
    assert out[38].done == 1 and out[38].fail == 0 and out[38].results[0].failed_step == 0


def test_beam_that_never_locks_fails_with_step_1_when_step_4_ends():
    # deadlines at counts 2, 4, 6 and 8 end the steps in 9, 13, 17 and 21
    cfg = CalConfig(tmo_gain=2, tmo_offset=2, tmo_freq=2, tmo_phase=2, tmo_lms=2)
    out = locked_run(26, cfg, lambda t: BeamStatus())
    assert [out[t].step for t in (9, 10, 13, 14, 17, 18, 21, 22, 23, 24)] == [1, 2, 2, 3, 3, 4,
                                                                              4, 5, 5, 0]
    assert all(o.failed_beams == 0 for o in out[:22])
    assert out[22].failed_beams == 1 and out[22].results[0].failed_step == 1
    assert out[24].fail == 1 and out[24].done == 1


def test_lock_of_a_later_step_does_not_count():
    # phase lock alone holds from the start: steps 1 to 3 run to their deadlines, step 4 ends
    # in its first cycle 18, and step 5 times out at count 10 in 25 with step 5 failed
    cfg = CalConfig(tmo_gain=2, tmo_offset=2, tmo_freq=2, tmo_phase=2, tmo_lms=2)
    out = locked_run(30, cfg, lambda t: BeamStatus(phase_lock=1))
    assert [out[t].step for t in (9, 10, 17, 18, 19, 25, 26, 27)] == [1, 2, 3, 4, 5, 5, 5, 0]
    assert out[25].failed_beams == 0 and out[26].failed_beams == 1
    assert out[27].results[0].failed_step == 5


def test_empty_mask_ends_every_step_at_once():
    model = Calseq()
    out = [model.step(CalInputs(start=int(t == 0), acquire=1, beam_mask=0,
                                status=[BeamStatus()])) for t in range(14)]
    assert [o.step for o in out[:13]] == [0, 1, 1, 1, 1, 1, 2, 3, 4, 5, 5, 0, 0]
    assert [o.busy for o in out[:12]] == [0] + [1] * 10 + [0]
    assert out[11].done == 1 and out[11].fail == 0


def test_run_without_sweep_never_shows_the_sweep_step():
    model = Calseq(num_beams=2)
    runs = {}
    for acquire, sweep in ((1, 0), (0, 0), (0, 1)):
        out = [model.step(CalInputs(start=int(t == 0), acquire=acquire, sweep=sweep,
                                    beam_mask=0, status=[BeamStatus()] * 2))
               for t in range(16)]
        runs[acquire, sweep] = [o.step for o in out if o.busy]
    assert runs[1, 0] == [1, 1, 1, 1, 1, 2, 3, 4, 5, 5]
    assert runs[0, 0] == [0]
    assert runs[0, 1] == [6, 6, 6]


class Bench:
    """Beam and monitor stand-ins for the sweep: swaps never pend, and done rises five
    cycles after a start with the jitter of the active cutoff."""

    def __init__(self, cfg, presets, jitter, invalid=()):
        self.model = Calseq()
        self.cfg = cfg
        self.presets = presets
        self.jitter = jitter
        self.invalid = list(invalid)
        self.cutoff = 5
        self.active = [1000 + k for k in range(33)]
        self.shadow = [0] * 33
        self.done_at = None
        self.outputs = []
        self.writes = []
        self.swaps = []
        self.starts = []
        self.loops = LoopEnable()

    def run(self, cycles, start=0, abort_at=()):
        aborts = {abort_at} if isinstance(abort_at, int) else set(abort_at)
        for t in range(cycles):
            done = int(self.done_at is not None and t >= self.done_at)
            invalid = self.invalid[len(self.starts) - 1] if done and len(self.starts) <= len(self.invalid) else 0
            inputs = CalInputs(start=int(t == start), abort=int(t in aborts), sweep=1,
                               beam_mask=1, cfg=self.cfg, status=[BeamStatus()],
                               qm_done=done, qm_invalid=invalid,
                               qm_jitter=self.jitter.get(self.cutoff, 999) if done else 0,
                               presets=self.presets, active_coef=[list(self.active)],
                               cutoffs=[self.cutoff], loop_enable=self.loops)
            out = self.model.step(inputs)
            self.outputs.append(out)
            if out.coef_write[0] is not None:
                self.writes.append((t, out.coef_write[0]))
                index, value = out.coef_write[0]
                self.shadow[index] = value
            if out.swap[0] is not None:
                self.swaps.append((t, out.swap[0]))
                self.cutoff = out.swap[0]
                self.active, self.shadow = self.shadow, self.active
            if out.qm_start:
                self.starts.append(t)
                self.done_at = t + 5
        return self.outputs


def presets_with(cutoffs):
    return [([16 * p + k for k in range(33)], cutoffs.get(p, 8)) for p in range(8)]


def test_sweep_picks_the_lowest_jitter():
    cfg = CalConfig(preset_mask=0b101, settle=2, tmo_measure=100)
    bench = Bench(cfg, presets_with({2: 3}), {8: 300, 3: 200})
    out = bench.run(600)

    # points 8 (preset 0 at cutoff 8) and 35 (preset 2 at cutoff 3), then preset 2 again
    assert [cutoff for _, cutoff in bench.swaps] == [8, 3, 3]
    assert [value for _, (_, value) in bench.writes[:33]] == list(range(33))
    assert [value for _, (_, value) in bench.writes[33:66]] == [32 + k for k in range(33)]
    assert [index for _, (index, _) in bench.writes[66:]] == list(range(33))

    # beam in 1, numbers 0 to 8 in 2 to 10, swap wait in 11, load in 12 to 45 with writes
    # issued 13 to 45 and seen a cycle later, swap seen in 47, swap wait 48, settling 49 to 53,
    # start issued in 54
    assert bench.writes[0][0] == 14 and bench.writes[32][0] == 46
    assert bench.swaps[0][0] == 47
    assert bench.starts[0] == 55

    # done in 60, next point 61, numbers 9 to 35 in 62 to 88, swap wait 89, swap seen in 125;
    # done in 138, next point 139, numbers 36 to 127 in 140 to 231, apply 232, swap wait 233
    assert bench.starts[1] == 133
    assert [t for t, _ in bench.swaps] == [47, 125, 269]
    assert out[60].qm_select == 0 and out[60].step == 6

    final = out[-1]
    assert final.done == 1 and final.fail == 0 and final.busy == 0
    result = final.results[0]
    assert (result.valid, result.preset, result.cutoff, result.jitter) == (1, 2, 3, 200)
    assert result.word == 2 | 1 << 3 | 3 << 8 | 200 << 16


def test_equal_jitter_keeps_the_lower_point_and_invalid_window_retries():
    cfg = CalConfig(preset_mask=0b11, settle=1, tmo_measure=100)
    bench = Bench(cfg, presets_with({}), {8: 250}, invalid=[1, 0, 0])
    out = bench.run(700)

    # point 8 is measured twice (the first window is invalid), point 24 once
    assert len(bench.starts) == 3
    # done 5 cycles after the start, settling of 2 cycles per bit plus one, start registered
    assert bench.starts[1] - bench.starts[0] == 5 + (2 * 1 + 1) + 2
    result = out[-1].results[0]
    assert (result.valid, result.preset, result.cutoff, result.jitter) == (1, 0, 8, 250)


def test_no_valid_point_fails_the_sweep():
    cfg = CalConfig(preset_mask=0b1, settle=1, tmo_measure=100, retries=2)
    bench = Bench(cfg, presets_with({}), {8: 250}, invalid=[1, 1, 1])
    out = bench.run(400)
    assert len(bench.starts) == 3
    assert len(bench.swaps) == 1
    assert out[-1].fail == 1 and out[-1].failed_beams == 1
    assert out[-1].results[0].failed_step == 6 and out[-1].results[0].valid == 0


def test_abort_before_the_first_swap_returns_the_owned_fields():
    cfg = CalConfig(preset_mask=0b1, settle=50, tmo_measure=100)
    bench = Bench(cfg, presets_with({}), {8: 250})
    out = bench.run(200, abort_at=30)
    assert out[30].busy == 1 and out[31].busy == 0
    assert out[31].fail == 1 and out[31].done == 0 and out[31].step == 0
    assert bench.starts == [] and bench.swaps == []
    assert all(o.coef_write[0] is None and o.swap[0] is None for o in out[31:])
    assert bench.active == [1000 + k for k in range(33)] and bench.cutoff == 5


def test_abort_after_a_sweep_swap_restores_the_bank():
    cfg = CalConfig(preset_mask=0b1, settle=50, tmo_measure=100)
    bench = Bench(cfg, presets_with({}), {8: 250})
    bench.loops = LoopEnable(0, 0, 0, 0, 0)
    out = bench.run(200, abort_at=60)

    # swap wait in 61, saved bank seen 64 to 96, saved cutoff 97, second wait 98, idle from 99
    assert [o.busy for o in out[60:100]] == [1] * 39 + [0]
    assert all(o.step == 6 and o.fail == 1 and o.done == 0 for o in out[61:99])
    assert out[99].fail == 1 and out[99].done == 0
    restored = [(t, write) for t, write in bench.writes if t > 60]
    assert [t for t, _ in restored] == list(range(64, 97))
    assert [value for _, (_, value) in restored] == [1000 + k for k in range(33)]
    assert bench.swaps == [(47, 8), (97, 5)]
    assert bench.active == [1000 + k for k in range(33)] and bench.cutoff == 5
    assert bench.shadow == list(range(33))
    assert bench.starts == []
    assert all(o.qm_select == 0 and o.beam_enable[0] == 1 for o in out[61:99])
    assert all(vars(o.loop_enable[0]) == vars(LoopEnable()) for o in out[61:99])
    assert vars(out[99].loop_enable[0]) == vars(bench.loops)


def test_abort_during_the_restore_has_no_effect():
    cfg = CalConfig(preset_mask=0b1, settle=50, tmo_measure=100)
    plain = Bench(cfg, presets_with({}), {8: 250})
    plain.run(200, abort_at=60)
    bench = Bench(cfg, presets_with({}), {8: 250})
    bench.run(200, abort_at=(60, 61, 75, 96, 97))
    assert bench.writes == plain.writes and bench.swaps == plain.swaps
    assert [o.busy for o in bench.outputs] == [o.busy for o in plain.outputs]


def test_abort_as_the_sweep_ends_leaves_the_applied_point():
    cfg = CalConfig(preset_mask=0b1, settle=2, tmo_measure=100)
    plain = Bench(cfg, presets_with({}), {8: 250})
    out = plain.run(600)
    last = max(t for t, o in enumerate(out) if o.busy)
    bench = Bench(cfg, presets_with({}), {8: 250})
    out = bench.run(600, abort_at=last)
    assert out[last + 1].busy == 0 and out[last + 1].fail == 1 and out[last + 1].done == 0
    assert bench.swaps == plain.swaps and bench.writes == plain.writes
