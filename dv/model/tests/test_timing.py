import math
import random
from dataclasses import replace
from pathlib import Path

import pytest

import afe_loop
import channel

from bittrue import timing as tm
from bittrue.preeq import Lanes

ONE = 1 << 21


def test_interpolator_examples():
    assert tm.interpolate(5, 10, 20, 30, 0) == 10
    assert tm.interpolate(0, 10, 20, 30, 128) == 15
    # 12.5 at mu = 1/4: t = 60 and 60 x 10923 / 2^18 rounds to 3
    assert tm.interpolate(0, 10, 20, 30, 64) == 13
    # a cubic through (-1, 0), (0, 0), (1, 0), (2, 60) at mu = 1/2 is 60 x (-1/16) = -3.75
    assert tm.interpolate(0, 0, 0, 60, 128) == -4


def test_crossing_error_examples():
    # a = 10, b = -10 crosses half way: f = 4, tau = 0.5 sample
    assert tm.crossing_error(10, -10, 0, ONE // 2, 4 * ONE, 0) == 0
    # a = 30, b = -10 crosses at 0.75 sample: f = 6, grid point at 0.5, late by 0.25
    assert tm.crossing_error(30, -10, 0, ONE // 2, 4 * ONE, 0) == ONE // 4
    # rising pair of the previous word, crossing at -0.5; grid point one period back
    assert tm.crossing_error(-10, 10, -1, 3 * ONE, 4 * ONE, 0) == -ONE // 2 - 3 * ONE + 4 * ONE


def test_nco_split_correction():
    model = tm.Timing()
    model.remainder = int(2.05 * ONE)
    model.corr = -int(0.10 * ONE)
    lanes = Lanes(valid=1, mode=0)
    _, _, _, mu, _ = model.step(lanes, cfg=tm.TimingCfg(timing_en=0))
    assert mu is None
    assert model.remainder == 0 and model.carry == int(2.05 * ONE) - 2 * ONE - int(0.10 * ONE)
    carry = model.carry
    _, _, _, mu, _ = model.step(lanes, cfg=tm.TimingCfg(timing_en=0))
    assert mu == 0
    assert model.remainder == 4 * ONE - 2 * ONE + carry


def phase_errors_after_flush(first_word):
    model = tm.Timing()
    model.step(Lanes(valid=1, mode=0, sample0=40, sample1=40))
    model.step(Lanes(valid=1, mode=0, sample0=40, sample1=40), flush=1)
    errors = []
    for lanes in (first_word, Lanes(valid=1, mode=0, sample0=-40, sample1=-40), Lanes()):
        errors.append(model.step(lanes)[1])
    return errors


def test_first_word_after_flush_keeps_its_own_pair():
    # a crossing between the two samples of the first word counts, two cycles later
    errors = phase_errors_after_flush(Lanes(valid=1, mode=0, sample0=30, sample1=-30))
    assert errors[:2] == [None, None] and errors[2] is not None
    # the word before the flush is no prev, so a sign change across the flush never counts
    errors = phase_errors_after_flush(Lanes(valid=1, mode=0, sample0=-30, sample1=-30))
    assert errors == [None, None, None]


def test_strobe_rate_at_4x_and_8x():
    for mode, lanes_per_word in ((0, 2), (1, 1)):
        model = tm.Timing()
        strobes = 0
        cycles = 4000
        for _ in range(cycles):
            _, _, _, mu, _ = model.step(Lanes(valid=1, mode=mode), cfg=tm.TimingCfg(timing_en=0))
            strobes += mu is not None
        assert strobes == cycles * lanes_per_word // 4


def sine_lanes(t, phase=0.0, delta0=0, delta1=0):
    angle = 2 * math.pi * (2 * t + phase) / 24.0
    sample0 = int(round(60 * math.sin(angle))) + delta0
    sample1 = int(round(60 * math.sin(angle + 2 * math.pi / 24.0))) + delta1
    return Lanes(valid=1, mode=0, sample0=sample0, sample1=sample1)


def first_difference(phase, word, delta0=0, delta1=0, cycles=520, with_carry=False):
    cfg = tm.TimingCfg(fd_en=0)
    first, second = tm.Timing(), tm.Timing()
    for t in range(cycles):
        a = first.step(sine_lanes(t, phase), cfg=cfg)
        carry_a = first.carry
        perturbed = sine_lanes(t, phase, delta0, delta1) if t == word else sine_lanes(t, phase)
        b = second.step(perturbed, cfg=cfg)
        carry_b = second.carry
        if t >= word and (a[2] != b[2] or a[3] != b[3]):
            return t, first
        # carry_q as registered in this cycle is seen in the next one
        if with_carry and t >= word and carry_a != carry_b:
            return t + 1, first
    return None, first


def test_loop_latency_from_lanes():
    # a word whose two samples straddle zero; a larger sample 1 moves the crossing earlier
    word = next(t for t in range(496, 520)
                if sine_lanes(t, 1.37).sample0 * sine_lanes(t, 1.37).sample1 < 0)
    delta = 30 if sine_lanes(word, 1.37).sample1 > 0 else -30
    changed, model = first_difference(1.37, word, delta1=delta)
    assert model.state == tm.TRACK
    assert changed == word + 4


def test_split_correction_delays_the_remainder():
    # with the phase at 0 every word starts on a lane boundary (remainder 2.0, then 0), so a
    # negative correction in cycle 501 only reaches carry_q in 502 and the remainder moves in 503
    changed, _ = first_difference(0.0, 498, delta0=-20)
    assert changed == 498 + 5
    changed, _ = first_difference(0.0, 498, delta0=-20, with_carry=True)
    assert changed == 498 + 4


class Locked(Exception):
    pass


@pytest.mark.long
def test_timing_locks_within_the_acquisition_budget():
    # phase lock within 820 bits (1,640 cycles at 4x) from +-2 % and random phase over seeds 3
    # to 7; the centre and drift tests are masked so that no false hold is judged here, and
    # each run stops at its first cycle in TRACK
    case_file = Path(__file__).resolve().parents[2] / "tests/cases/acquire_plus2.json"
    lock_cycles = {}
    for offset in (0.02, -0.02):
        for seed in range(3, 8):
            params = replace(channel.load_params(case_file), freq_offset=offset, seed=seed,
                             bits=4000)
            case = channel.synthesize(params)
            writes = afe_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1)
            writes[4] = [(0x030, 0x0020_0823)]
            writes.update(afe_loop.preeq_writes(params, 40))
            first_track = []

            def probe(t, beam):
                if beam.timing.state == tm.TRACK:
                    first_track.append(t)
                    raise Locked

            try:
                afe_loop.run(case, writes, probe=probe)
            except Locked:
                pass
            lock_cycles[(offset, seed)] = first_track[0] if first_track else None
    assert all(c is not None and c <= 1640 for c in lock_cycles.values()), lock_cycles


def test_estimate_measures_the_period_over_the_first_span():
    model = tm.Timing()
    model.acc = 1000 << 12
    model.period = 4 * ONE + 1000
    cfg = tm.TimingCfg(fd_en=1)
    strobe_cycles = []
    seen = []
    for t in range(400):
        _, _, _, mu, status = model.step(Lanes(valid=1, mode=0), cfg=cfg)
        seen.append(status["freq_avg"])
        if mu is not None:
            strobe_cycles.append(t)
    assert model.acc == 1000 << 12

    # origin at the strobe of cycle 0; the span of 2^6 strobes ends at strobe 64, is taken one
    # cycle behind the NCO and registered in est_q one cycle later
    end = strobe_cycles[64]
    assert set(seen[:end + 3]) == {0}
    assert seen[end + 3] == 1000
    # the next span doubles from the same origin and ends at strobe 128
    assert model.span == 8 and model.est == model.est_prev == 1000 << 12


def test_estimate_age_chooses_the_coast_value():
    model = tm.Timing()
    model.state = tm.ACQUIRE
    model.locks_prev = (1, 0)
    model.est, model.est_prev, model.age = 5 << 12, 3 << 12, 63
    lanes = Lanes(valid=1, mode=0)
    model.step(lanes, hold_defect=1)
    assert model.acc == 3 << 12

    # later cycles of the hold keep the coast value
    model.est = 9 << 12
    model.step(lanes, hold_defect=1)
    assert model.acc == 3 << 12

    model = tm.Timing()
    model.state = tm.TRACK
    model.locks_prev = (1, 1)
    model.est, model.est_prev, model.age = 5 << 12, 3 << 12, 64
    model.step(lanes, hold_settle=1)
    assert model.acc == 5 << 12


def test_hold_in_pull_in_keeps_the_frequency():
    model = tm.Timing()
    model.acc = 7 << 12
    model.est, model.est_prev, model.age = 5 << 12, 3 << 12, 64
    model.step(Lanes(valid=1, mode=0), hold_defect=1)
    assert model.acc == 7 << 12


def close_window(history, used, off_grid, mean, model=None):
    # without a model, a fresh one is given the history; with one, its own history is kept
    if model is None:
        model = tm.Timing()
        model.clean_history = history
    cfg = tm.TimingCfg()
    model.window_count = (1 << cfg.fd_win_shift) - 1
    model.used, model.off_grid = used, off_grid
    model.sum = mean << (cfg.fd_win_shift + 1)
    model.loop(None, True, 0, cfg, (2, True, 0))
    return model


def test_frequency_lock_needs_three_of_four_clean_windows():
    # 64-strobe window: clean with 4 to 24 used residuals and at most half of them off the grid
    assert close_window(0b0111, 13, 6, 100).fd_close == (100, True)
    assert close_window(0b1011, 13, 6, 100).fd_close == (100, True)
    assert close_window(0b1101, 13, 6, 100).fd_close == (100, True)
    assert close_window(0b0011, 13, 6, 100).fd_close == (100, False)
    assert close_window(0b1001, 13, 6, 100).fd_close == (100, False)
    assert close_window(0b1111, 13, 7, 100).fd_close == (100, False)
    assert close_window(0b1111, 25, 0, 100).fd_close == (100, False)
    assert close_window(0b1111, 3, 0, 100).fd_close == (100, False)
    assert close_window(0b1111, 13, 0, 128 << 8).fd_close == (128 << 8, False)
    assert close_window(0b0011, 13, 6, 100).clean_history == 0b0111
    assert close_window(0b1111, 13, 6, 100).clean_history == 0b1111
    assert close_window(0b1111, 30, 6, 100).clean_history == 0b1110


def window_sequence(windows):
    # closes one window after the other in pull-in, each with its used and off-grid counts
    model = tm.Timing()
    results = []
    for used, off_grid in windows:
        close_window(None, used, off_grid, 100, model)
        results.append(model.fd_close[1])
        model.fd_close = None
    return results


def test_first_lock_on_the_fourth_window():
    assert window_sequence([(13, 6)] * 4) == [False, False, False, True]


def test_one_unclean_window_does_not_delay_lock():
    # 7 of 13 residuals off the grid make the third window unclean, and lock still comes with
    # the fifth window instead of the seventh
    assert window_sequence([(13, 6), (13, 6), (13, 7), (13, 6), (13, 6)]) == [
        False, False, False, False, True]
    assert window_sequence([(13, 6), (13, 7), (13, 6), (13, 6)]) == [False, False, False, False]
    assert window_sequence([(13, 7), (13, 6), (13, 6), (13, 6), (13, 6)]) == [
        False, False, False, False, True]
    # two unclean windows among the four before still hold lock off
    assert window_sequence([(13, 6), (13, 7), (13, 7), (13, 6), (13, 6), (13, 6), (13, 6)]) == [
        False, False, False, False, False, False, True]


def test_window_mean_is_half_the_residual_sum():
    # 64-strobe window: a residual sum of 12,800 closes as 12,800 >> 7 = 100
    model = tm.Timing()
    cfg = tm.TimingCfg()
    model.window_count = (1 << cfg.fd_win_shift) - 1
    model.used, model.off_grid, model.clean_history = 13, 6, 0b0111
    model.sum = 12800
    model.loop(None, True, 0, cfg, (2, True, 0))
    assert model.fd_close == (100, True)


def test_residual_is_taken_against_the_same_direction():
    model = tm.Timing()
    cfg = tm.TimingCfg()
    idle = (2, False, 0)
    model.loop((100, 0), False, 0, cfg, idle)
    assert model.stage1.rho_ok is False
    model.loop((5000, 1), False, 0, cfg, idle)
    assert model.stage1.rho_ok is False
    model.loop((300, 0), False, 0, cfg, idle)
    assert model.stage1.rho == 200 and model.stage1.rho_ok is True
    model.loop((5600, 1), False, 0, cfg, idle)
    assert model.stage1.rho == 600 and model.stage1.rho_ok is True

    # a hold clears the flags of both directions
    model.loop(None, False, 1, cfg, idle)
    model.loop((700, 0), False, 0, cfg, idle)
    assert model.stage1.rho_ok is False
    model.loop((5700, 1), False, 0, cfg, idle)
    assert model.stage1.rho_ok is False


def test_window_step_out_of_the_pull_in_range_restarts_from_nominal():
    cfg = tm.TimingCfg()
    idle = (2, False, 0)
    for start, step, expected in (((1 << 30) - (1 << 12), 1000, 0),
                                  (-(1 << 30) + (1 << 12), -1000, 0),
                                  ((1 << 30) - (1000 << 12), 1000, 1 << 30),
                                  (-(1 << 30) + (1000 << 12), -1000, -(1 << 30)),
                                  (0, 1000, 1000 << 12)):
        model = tm.Timing()
        model.acc = start
        model.fd_close = (step, False)
        model.loop(None, False, 0, cfg, idle)
        assert model.acc == expected

    # the integral path in ACQUIRE is held only to the 32-bit range
    model = tm.Timing()
    model.state = tm.ACQUIRE
    model.locks_prev = (1, 0)
    model.acc = 1 << 30
    model.stage1 = tm.FirstStage(1 << 20, 0, False, False, False)
    model.loop(None, False, 0, cfg, idle)
    assert model.acc == (1 << 30) + (1 << 20)


def test_defect_hold_is_stretched_by_16_bits():
    model = tm.Timing()
    model.state = tm.TRACK
    model.locks_prev = (1, 1)
    model.est, model.est_prev, model.age = 5 << 12, 3 << 12, 64
    coasting = []
    for t in range(60):
        _, _, _, _, status = model.step(Lanes(valid=1, mode=0), hold_defect=int(t < 4))
        coasting.append(status["coasting"])

    # hold from cycle 0 to 3 plus a tail of 32 cycles, seen by coasting one cycle late
    assert coasting == [0] + [1] * 36 + [0] * 23
    assert model.acc == 5 << 12

    # a defect that rises inside the tail does not load the coast value again
    model = tm.Timing()
    model.state = tm.TRACK
    model.locks_prev = (1, 1)
    model.est, model.est_prev, model.age = 5 << 12, 3 << 12, 64
    for t in range(20):
        if t == 2:
            model.est = 9 << 12
        model.step(Lanes(valid=1, mode=0), hold_defect=int(t in (0, 10)))
    assert model.acc == 5 << 12


def test_tail_is_64_cycles_at_8x():
    model = tm.Timing()
    model.step(Lanes(valid=1, mode=1), hold_defect=1)
    assert model.tail == 64


def counter_update(state, count, good, track_good, **fields):
    # second stage of one error, with the first stage set by hand
    model = tm.Timing()
    model.state = state
    model.locks_prev = (1, int(state == tm.TRACK))
    model.lock_count = count
    model.stage1 = tm.FirstStage(0, 0, good, track_good, False)
    model.loop(None, False, 0, replace(tm.TimingCfg(), **fields), (2, False, 0))
    return model.lock_count, model.state


def test_lock_counter_in_acquire_uses_the_entry_test():
    assert counter_update(tm.ACQUIRE, 5, True, False) == (6, tm.ACQUIRE)
    assert counter_update(tm.ACQUIRE, 5, False, True) == (3, tm.ACQUIRE)
    assert counter_update(tm.ACQUIRE, 1, False, True) == (0, tm.ACQUIRE)
    assert counter_update(tm.ACQUIRE, 30, True, False, ph_exit_shift=10) == (1023, tm.TRACK)
    assert counter_update(tm.ACQUIRE, 30, False, True, ph_exit_shift=10) == (28, tm.ACQUIRE)


def test_entry_to_track_sets_the_counter_to_the_ceiling():
    entries = [counter_update(tm.ACQUIRE, 30, True, False, ph_exit_shift=shift)
               for shift in range(16)]
    ceilings = [31] * 6 + [63, 127, 255, 511] + [1023] * 6
    assert entries == [(ceiling, tm.TRACK) for ceiling in ceilings]


def test_entry_at_the_ceiling_outlasts_the_failures_that_end_an_entry_at_31():
    # enter TRACK with C = 63, then fail every error; a counter set to 31 at the entry would
    # leave on the 16th failure, the one set to C leaves on the 32nd
    model = tm.Timing()
    model.state = tm.ACQUIRE
    model.locks_prev = (1, 0)
    model.lock_count = 30
    cfg = replace(tm.TimingCfg(), ph_exit_shift=6)
    states = []
    for good in [True] + [False] * 33:
        model.stage1 = tm.FirstStage(0, 0, good, good, False)
        model.loop(None, False, 0, cfg, (2, False, 0))
        states.append((model.state, model.lock_count))
    assert states[0] == (tm.TRACK, 63)
    assert states[16] == (tm.TRACK, 31)
    assert states[31] == (tm.TRACK, 1)
    assert states[32] == (tm.ACQUIRE, 0)


def test_lock_counter_in_track_uses_the_exit_test_and_ceiling():
    assert counter_update(tm.TRACK, 31, False, True) == (31, tm.TRACK)
    assert counter_update(tm.TRACK, 31, True, False) == (29, tm.TRACK)
    assert counter_update(tm.TRACK, 31, False, True, ph_exit_shift=6) == (32, tm.TRACK)
    assert counter_update(tm.TRACK, 62, False, True, ph_exit_shift=6) == (63, tm.TRACK)
    assert counter_update(tm.TRACK, 63, False, True, ph_exit_shift=6) == (63, tm.TRACK)
    assert counter_update(tm.TRACK, 1022, False, True, ph_exit_shift=10) == (1023, tm.TRACK)
    assert counter_update(tm.TRACK, 1023, False, True, ph_exit_shift=10) == (1023, tm.TRACK)
    assert counter_update(tm.TRACK, 2, False, True, ph_exit_shift=10) == (3, tm.TRACK)

    # the exit happens at 0 and nowhere else
    assert counter_update(tm.TRACK, 500, True, False, ph_exit_shift=10) == (498, tm.TRACK)
    assert counter_update(tm.TRACK, 2, True, False, ph_exit_shift=10) == (0, tm.ACQUIRE)
    assert counter_update(tm.TRACK, 1, True, False, ph_exit_shift=10) == (0, tm.ACQUIRE)


def test_track_ceiling_is_clamped_to_5_to_10():
    ceilings = [counter_update(tm.TRACK, 2000, False, True, ph_exit_shift=shift)[0]
                for shift in range(16)]
    assert ceilings == [31] * 6 + [63, 127, 255, 511] + [1023] * 6


def test_lowered_ceiling_takes_effect_on_the_next_passing_error():
    assert counter_update(tm.TRACK, 200, False, True, ph_exit_shift=6) == (63, tm.TRACK)
    assert counter_update(tm.TRACK, 200, True, False, ph_exit_shift=6) == (198, tm.TRACK)
    assert counter_update(tm.TRACK, 1023, False, True, ph_exit_shift=0) == (31, tm.TRACK)


def first_stage(error, **fields):
    model = tm.Timing()
    model.state = tm.ACQUIRE
    model.loop((error, 0), False, 0, replace(tm.TimingCfg(), **fields), (2, False, 0))
    return model.stage1


def test_entry_and_exit_thresholds_are_open_bounds():
    # T_entry = 100 * 2^14 and T_exit = 150 * 2^14
    fields = {"ph_lock_thr": 100, "ph_exit_thr": 150}
    for error, good, track_good in ((0, True, True), (100 * 2**14 - 1, True, True),
                                    (100 * 2**14, False, True), (-100 * 2**14, False, True),
                                    (-100 * 2**14 + 1, True, True),
                                    (150 * 2**14 - 1, False, True),
                                    (150 * 2**14, False, False), (-150 * 2**14, False, False),
                                    (-150 * 2**14 + 1, False, True)):
        stage = first_stage(error, **fields)
        assert (stage.good, stage.track_good) == (good, track_good), error

    # an exit threshold below the entry threshold is taken as it is
    stage = first_stage(60 * 2**14, ph_lock_thr=100, ph_exit_thr=50)
    assert (stage.good, stage.track_good) == (True, False)


def test_off_grid_count_uses_the_grid_threshold():
    # with the entry threshold far away, only fd_grid_thr decides whether a residual is off grid
    for rho, off in ((90 * 2**14 - 1, 0), (90 * 2**14, 1), (-90 * 2**14, 1),
                     (-90 * 2**14 + 1, 0)):
        model = tm.Timing()
        model.stage1 = tm.FirstStage(0, rho, True, True, True)
        model.loop(None, False, 0, replace(tm.TimingCfg(), ph_lock_thr=20, fd_grid_thr=90),
                   (2, False, 0))
        assert (model.used, model.off_grid) == (1, off), rho


def exit_spans(shift, thr, losses, seed):
    # used crossings from a loss of lock at the ceiling to the exit from TRACK, with errors
    # spread evenly over one bit
    rng = random.Random(seed)
    cfg = replace(tm.TimingCfg(), ph_exit_thr=thr, ph_exit_shift=shift)
    spans = []
    for _ in range(losses):
        model = tm.Timing()
        model.state = tm.TRACK
        model.locks_prev = (1, 1)
        model.lock_count = (1 << shift) - 1
        crossings = 0
        while model.state == tm.TRACK:
            model.loop((rng.randrange(-2 * ONE, 2 * ONE), rng.randint(0, 1)), False, 0, cfg,
                       (2, False, 0))
            crossings += 1
        spans.append(crossings - 1)
    return spans


def test_exit_after_a_real_loss_of_lock_takes_the_stated_mean():
    for shift, thr in ((6, 128), (8, 150), (10, 128)):
        spans = exit_spans(shift, thr, 30, seed=shift)
        mean = ((1 << shift) - 1) / (2 - 3 * thr / 256)
        assert 0.9 * mean < sum(spans) / len(spans) < 1.1 * mean


def test_exit_after_a_real_loss_of_lock_within_the_stated_span():
    for shift, thr in ((6, 128), (8, 150)):
        spans = exit_spans(shift, thr, 200, seed=shift)
        bound = 2 * ((1 << shift) - 1) / (2 - 3 * thr / 256)
        late = [span for span in spans if span > bound]
        assert not late, f"C = {(1 << shift) - 1}, thr = {thr}: {len(late)} of 200 past {bound:.0f}"
