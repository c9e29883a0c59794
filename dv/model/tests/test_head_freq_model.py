from dataclasses import replace

import numpy as np
import pytest

from bittrue.head_freq import HF_FREQ, HF_STATUS, HeadFreq, HfCfg, HfFrame, shot_angle
from bittrue.timing import ACQUIRE, PULL_IN, TRACK, HfBeam

BEAMS = 4
AIDED = HfCfg(aid_en=1, step_shift=12, confirm_frames=2, window=131, aided_limit=16)
STEP = 1 << 12
MOVE = 37


def idle_beam(state=PULL_IN, acc=0, held=0, at_edge=0):
    return HfBeam(pull_in=int(state == PULL_IN and not held), held=held, at_edge=at_edge,
                  state=state, acc=acc)


class Bench:
    """Drives the unit cycle by cycle and keeps aid_o and status_o of every cycle."""

    def __init__(self, cfg=AIDED, frame_beats=32):
        self.unit = HeadFreq(BEAMS)
        self.cfg = cfg
        self.frame_beats = frame_beats
        self.beams = [idle_beam() for _ in range(BEAMS)]
        self.frames = [HfFrame(active=1) for _ in range(BEAMS)]
        self.aid = []
        self.status = []
        self.results_keep_state = False

    def cycle(self, beams=None, frames=None, cfg=None):
        """One cycle; beams and frames map a beam to its input of this cycle only."""
        self.aid.append(self.unit.outputs())
        self.status.append(self.unit.state)
        beam_in = [(beams or {}).get(b, self.beams[b]) for b in range(BEAMS)]
        if self.results_keep_state:
            # a phasor result leaves the beam's state, and with it the set, as it is
            beam_in = [replace(beam, pull_in=self.beams[b].pull_in, held=self.beams[b].held,
                               state=self.beams[b].state) if beam.phasor else beam
                       for b, beam in enumerate(beam_in)]
        frame_in = [(frames or {}).get(b, self.frames[b]) for b in range(BEAMS)]
        self.unit.step(cfg or self.cfg, self.frame_beats, beam_in, frame_in)
        return len(self.aid) - 1

    def run(self, count, **inputs):
        for _ in range(count):
            self.cycle(**inputs)

    def shown(self):
        """status_o of the coming cycle."""
        return self.unit.state


def track(bench, beams, acc=None):
    for b in beams:
        bench.beams[b] = idle_beam(TRACK, acc=(acc or {}).get(b, 0))


def mark(bench, beams):
    bench.cycle(frames={b: HfFrame(active=1, mark=1) for b in beams})


def confirm(bench, beams, frames=2):
    for _ in range(frames):
        mark(bench, beams)
        bench.run(3)


# shared pull-in


def test_membership_shows_one_cycle_later():
    bench = Bench()
    t = bench.cycle()
    bench.cycle()
    assert bench.status[t].shared_set == [0] * BEAMS
    assert bench.status[t + 1].shared_set == [1] * BEAMS
    assert [aid.member for aid in bench.aid[t + 1]] == [1] * BEAMS

    # a held, a flushed and a running beam are not counted
    bench.beams[1] = idle_beam(held=1)
    bench.frames[2] = HfFrame(active=0)
    bench.beams[3] = idle_beam(ACQUIRE)
    t = bench.cycle()
    bench.cycle()
    assert bench.status[t + 1].shared_set == [1, 0, 0, 0]


def test_aid_off_has_no_members():
    bench = Bench(cfg=HfCfg())
    bench.run(10)
    assert bench.shown().shared_set == [0] * BEAMS
    assert not any(aid.member or aid.aid or aid.valid for aid in bench.unit.outputs())


def phasor(re, im):
    return HfBeam(pull_in=1, state=PULL_IN, phasor=1, re=re, im=im)


def reference_theta(re, im):
    """Angle of a shot sum in 2^16 per turn, worked in floating point."""
    return np.angle(complex(re, im)) / (2 * np.pi) * 2 ** 16


def started(cfg, members=(1,)):
    """A bench whose shots start afresh: one cycle without aid, then the two cycles in which
    results are not counted. Only the beams of members stay in PULL_IN, and a result of any
    beam is counted, so that a shot of shot_results 1 ends on one result."""
    bench = Bench(cfg=cfg)
    bench.results_keep_state = True
    for b in range(BEAMS):
        if b not in members:
            bench.beams[b] = idle_beam(ACQUIRE)
    bench.cycle(cfg=replace(cfg, aid_en=0))
    bench.run(2)
    return bench


def make_provisional(bench, shared):
    """One shot of one result at angle 0, which makes H provisional with S unchanged."""
    bench.cfg = replace(bench.cfg, shots=1, shot_results=1)
    bench.unit.state.shared = shared
    t = bench.cycle(beams={0: phasor(1 << 20, 0)})
    bench.run(MOVE + 2)
    assert bench.shown().valid and not bench.shown().confirmed
    return t


def angle_tolerance(re, im):
    """Bound of the angle error in 2^16 per turn: half an LSB for the final rounding, half for
    the rounded arctangents and a third for the last step, plus the truncated shifts of x and
    y, below one LSB of theirs in each of the 16 steps, against the magnitude after the
    normalization and the gain of 1.647."""
    magnitude = abs(complex(re, im))
    largest = max(abs(re), abs(im))
    for _ in range(14):
        if largest >= 2 ** 23:
            magnitude, largest = magnitude / 2, largest / 2
        elif largest < 2 ** 22:
            magnitude, largest = magnitude * 2, largest * 2
    return 1.4 + 16 * 2 ** 0.5 / (1.647 * magnitude) * 2 ** 16 / (2 * np.pi)


def test_angle_of_a_shot_sum_matches_a_float_angle():
    rng = np.random.default_rng(7)
    sums = [(1 << 20, 0), (0, 1 << 20), (-(1 << 20), 0), (0, -(1 << 20)), (5000, 5000),
            (-7000, 1), (-7000, -1), (-(1 << 37), (1 << 37) - 1), ((1 << 37) - 1, -(1 << 37)),
            (-1, 0), (3, 4)]
    for scale in (10, 16, 23, 30, 37):
        for _ in range(200):
            sums.append(tuple(int(value) for value in
                              rng.integers(-(1 << scale), 1 << scale, size=2)))
    for re, im in sums:
        if (re, im) == (0, 0):
            continue
        theta = shot_angle(re, im)
        assert -(1 << 15) <= theta < 1 << 15
        difference = (theta - reference_theta(re, im) + 2 ** 15) % 2 ** 16 - 2 ** 15
        assert abs(difference) <= angle_tolerance(re, im), (re, im, theta)
    assert shot_angle(0, 0) == 0


# angles within a quarter turn, so that the move at b = 3 stays in the pull-in range
@pytest.mark.parametrize("re, im", [(1 << 20, 0), (5000, 5000), (7000, -3000),
                                    (123456, -654321), ((1 << 36) - 1, -(3 << 36)),
                                    (0, -(1 << 12)), (40000, 1)])
@pytest.mark.parametrize("block", [3, 7])
def test_shot_moves_shared_by_the_angle_of_its_sum(re, im, block):
    bench = started(replace(AIDED, blocks=(block, 4, 4), shot_results=1))
    t = bench.cycle(beams={1: phasor(re, im)})
    bench.run(MOVE + 2)
    assert bench.status[t + MOVE].shared == 0
    shared = bench.status[t + MOVE + 1].shared
    unit = 1 << (19 - block)
    assert shared % unit == 0
    theta = shared // unit
    assert abs(theta - reference_theta(re, im)) <= angle_tolerance(re, im)
    assert bench.status[t + MOVE].shot == 0 and bench.status[t + MOVE + 1].shot == 1
    assert bench.unit.read(HF_STATUS) >> 4 & 3 == 1


def test_zero_sum_does_not_move_shared():
    bench = started(replace(AIDED, shot_results=1))
    bench.unit.state.shared = 5 << 20
    t = bench.cycle(beams={0: phasor(0, 0)})
    bench.run(MOVE + 2)
    assert bench.status[t + MOVE + 1].shared == 5 << 20
    assert bench.status[t + MOVE + 1].shot == 1


@pytest.mark.parametrize("members", [(1,), (0, 2), (0, 1, 3), (0, 1, 2, 3)])
def test_a_shot_takes_shot_results_windows_of_each_member(members):
    # two windows of each member end the shot, whatever the number of members
    bench = started(replace(AIDED, shot_results=2), members=members)
    needed = 2 * len(members)
    for count in range(1, needed + 1):
        u = bench.cycle(beams={members[count % len(members)]: phasor(1 << 20, 1 << 18)})
    bench.run(MOVE + 2)
    assert bench.unit.events.get("shot", 0) == 1
    assert bench.status[u + MOVE].shot == 0 and bench.status[u + MOVE + 1].shot == 1
    assert bench.status[u + MOVE + 1].shared != 0


def test_a_member_that_leaves_ends_the_shot_without_a_result():
    # four members and one result each but the last, which is held: the hold lowers n to 3
    bench = started(replace(AIDED, shot_results=1), members=(0, 1, 2, 3))
    for b in range(3):
        bench.cycle(beams={b: phasor(1 << 20, 0)})
    bench.run(5)
    assert bench.unit.events.get("shot", 0) == 0
    bench.beams[3] = idle_beam(held=1)
    u = bench.cycle()
    bench.run(MOVE + 2)
    assert bench.unit.events.get("shot", 0) == 1
    assert bench.status[u + MOVE].shot == 0 and bench.status[u + MOVE + 1].shot == 1


def test_results_of_a_shot_are_summed_over_beams_and_cycles():
    bench = started(replace(AIDED, shot_results=5))
    results = [{0: phasor(90000, 10000)}, {1: phasor(-20000, 70000), 2: phasor(3000, -500)},
               {}, {3: phasor(50000, 60000)}]
    for inputs in results:
        bench.cycle(beams=inputs)
        assert bench.shown().shot == 0

    # two results in the cycle that reaches five: both are counted
    last = {0: phasor(-10000, 80000), 2: phasor(7, 9)}
    u = bench.cycle(beams=last)
    bench.run(MOVE + 2)
    values = [value for inputs in results + [last] for value in inputs.values()]
    total = (sum(value.re for value in values), sum(value.im for value in values))
    assert bench.status[u + MOVE].shared == 0
    theta = bench.status[u + MOVE + 1].shared >> 16
    assert abs(theta - reference_theta(*total)) <= 1.5


def test_results_are_not_counted_during_an_angle_or_just_after_a_start():
    bench = started(replace(AIDED, shot_results=1))
    quarter = phasor(0, 1 << 20)
    u = bench.cycle(beams={0: phasor(1 << 20, 0)})

    # every result from the cycle after the last one to the move is left out
    for _ in range(MOVE):
        m = bench.cycle(beams={1: quarter})
    assert m == u + MOVE

    # the move is a start: the next two cycles count nothing, the third does
    bench.cycle(beams={2: quarter})
    bench.cycle(beams={2: quarter})
    w = bench.cycle(beams={3: phasor(-(1 << 20), 1 << 14)})
    bench.run(MOVE + 2)
    assert bench.status[m + 1].shared == 0
    assert bench.status[m + 1].shot == 1

    # shot 1 uses b = 5
    theta = bench.status[w + MOVE + 1].shared / (1 << 14)
    assert abs(theta - reference_theta(-(1 << 20), 1 << 14)) <= 1.5
    assert bench.unit.events["results_not_counted"] == MOVE + 2


def test_three_shots_make_h_provisional_with_their_own_blocks():
    bench = started(replace(AIDED, shot_results=1))
    angles = [(30000, 10000), (-5000, 20000), (8000, -3000)]
    blocks = [3, 5, 6]
    shared = 0
    for index, (re, im) in enumerate(angles):
        u = bench.cycle(beams={index: phasor(re, im)})
        bench.run(MOVE + 3)
        move = u + MOVE
        step = bench.status[move + 1].shared - bench.status[move].shared
        unit = 1 << (19 - blocks[index])
        assert step % unit == 0
        assert abs(step // unit - reference_theta(re, im)) <= 1.5
        shared += step

        # the start of the move reaches the beams two cycles later with the next block
        assert [aid.start for aid in bench.aid[move + 1]] == [0] * BEAMS
        assert [aid.start for aid in bench.aid[move + 2]] == [1] * BEAMS
        if index < 2:
            assert bench.status[move].valid == 0 and bench.status[move + 1].valid == 0
            assert bench.status[move + 1].shot == index + 1
            assert bench.aid[move + 2][0].block == blocks[index + 1]
            assert bench.aid[move + 2][0].window == 7
    state = bench.status[move + 1]
    assert (state.valid, state.confirmed, state.freq, state.shared) == (1, 0, shared, shared)
    assert bench.unit.events["provisional"] == 1
    assert not any(aid.pull for aid in bench.aid[move + 2])


def test_shots_written_low_make_the_current_move_the_last():
    bench = started(replace(AIDED, shot_results=1))
    u = bench.cycle(beams={0: phasor(1 << 20, 1 << 10)})
    bench.run(MOVE - 1)
    bench.cfg = replace(bench.cfg, shots=0)
    bench.run(2)
    assert bench.status[u + MOVE + 1].valid == 1
    assert bench.status[u + MOVE + 1].freq == bench.status[u + MOVE + 1].shared != 0


def test_move_is_limited_to_the_pull_in_range():
    # a quarter turn at b = 3 moves S by exactly 2^30, the end of the range
    cases = ((0, 1, 1 << 30), (1 << 12, 1, 1 << 30), (-(1 << 30), 1, 0),
             (-(1 << 12), -1, -(1 << 30)), (-(1 << 30), -1, -(1 << 30)))
    for start, turn, expected in cases:
        bench = started(replace(AIDED, shot_results=1))
        bench.unit.state.shared = start
        u = bench.cycle(beams={0: phasor(0, turn << 20)})
        bench.run(MOVE + 2)
        assert bench.status[u + MOVE + 1].shared == expected


def test_empty_set_drops_the_angle_and_restarts_the_shots():
    bench = started(replace(AIDED, shot_results=1))
    bench.unit.state.shared = 7 << 20
    bench.unit.state.shot = 2
    u = bench.cycle(beams={0: phasor(0, 1 << 20)})
    bench.run(10)
    for b in range(BEAMS):
        bench.beams[b] = idle_beam(ACQUIRE)
    t = bench.cycle()
    for b in range(BEAMS):
        bench.beams[b] = idle_beam()
    bench.run(MOVE + 2)
    assert bench.status[t + 1].shared == 0 and bench.status[t + 1].shot == 0
    assert all(state.shared == 0 for state in bench.status[t + 1:])
    assert not any(state.valid for state in bench.status)
    assert [aid.start for aid in bench.aid[t + 2]] == [1] * BEAMS
    assert bench.aid[t + 2][0].block == 3
    assert "shot" not in bench.unit.events
    assert u + MOVE < len(bench.status)


def test_small_shot_sums_keep_their_precision():
    for re, im in ((3, 4), (-7000, 1), (300, -299), (1 << 8, 1 << 7), (-97, -211)):
        theta = shot_angle(re, im)
        difference = (theta - reference_theta(re, im) + 2 ** 15) % 2 ** 16 - 2 ** 15
        assert abs(difference) <= 3, (re, im, theta)


def test_a_shot_starts_in_the_first_cycle_after_reset():
    cfg = replace(AIDED, blocks=(5, 6, 7), win_shift=6, shot_results=1)
    bench = Bench(cfg=cfg)
    t = bench.cycle()
    bench.cycle(beams={0: phasor(1 << 20, 0)})
    bench.cycle(beams={1: phasor(1 << 20, 0)})
    bench.run(2)
    assert bench.status[t + 1].start == 1 and bench.status[t + 1].shot == 0
    assert bench.status[t + 2].start == 0
    assert [aid.start for aid in bench.aid[t + 2]] == [1] * BEAMS
    assert (bench.aid[t + 2][0].block, bench.aid[t + 2][0].window) == (5, 6)
    assert not any(aid.start for aid in bench.aid[t + 3])
    assert bench.unit.events["results_not_counted"] == 2
    assert "shot" not in bench.unit.events


def test_start_stays_high_while_the_set_is_empty():
    bench = Bench(cfg=HfCfg())
    bench.run(6)
    assert all(aid.start and not aid.pull for aid in bench.aid[-1])
    assert (bench.aid[-1][0].block, bench.aid[-1][0].window) == (3, 7)
    assert bench.shown().shot == 0


def test_pull_fields_are_limited_and_act_at_the_next_start():
    cfg = replace(AIDED, blocks=(1, 0, 7), win_shift=15, shot_results=1)
    bench = started(cfg)
    assert (bench.aid[-1][0].block, bench.aid[-1][0].window) == (2, 12)

    # a new block field during the shot waits for the move
    bench.cfg = replace(cfg, blocks=(6, 5, 7), win_shift=3)
    u = bench.cycle(beams={0: phasor(1, 0)})
    bench.run(MOVE + 3)
    assert (bench.aid[u + MOVE + 1][0].block, bench.aid[u + MOVE + 1][0].window) == (2, 12)
    assert (bench.aid[u + MOVE + 2][0].block, bench.aid[u + MOVE + 2][0].window) == (5, 3)


def test_pull_needs_aid_en_invalid_h_and_a_beam_not_alone():
    bench = Bench()
    bench.run(2)
    assert [aid.pull for aid in bench.aid[-1]] == [1] * BEAMS
    bench.unit.state.alone_set = [0, 1, 0, 0]
    bench.run(1)
    assert [aid.pull for aid in bench.unit.outputs()] == [1, 0, 1, 1]


def test_shared_is_kept_while_every_member_is_held():
    bench = started(AIDED)
    bench.unit.state.shared = 200 * STEP
    for b in range(BEAMS):
        bench.beams[b] = idle_beam(held=1)
    t = bench.cycle()
    bench.run(8)
    assert bench.status[t + 1].shared_set == [0] * BEAMS
    assert bench.shown().shared == 200 * STEP
    assert bench.shown().shot == 0

    # a flushed beam is not parked, and S is zeroed in the first cycle with neither
    bench.frames = [HfFrame(active=0) for _ in range(BEAMS)]
    t = bench.cycle()
    bench.run(2)
    assert bench.status[t].shared == 200 * STEP
    assert bench.status[t + 1].shared == 0


def test_empty_set_zeroes_shared():
    bench = started(AIDED)
    bench.unit.state.shared = 25 * STEP
    for b in range(BEAMS):
        bench.beams[b] = idle_beam(ACQUIRE)
    t = bench.cycle()
    assert bench.status[t].shared == 25 * STEP
    assert bench.shown().shared == 0


# provisional H


def test_results_while_h_is_valid_are_not_counted():
    bench = started(AIDED)
    make_provisional(bench, 100 * STEP)
    for _ in range(MOVE + 4):
        bench.cycle(beams={0: phasor(0, 1 << 20)})
    assert bench.shown().freq == 100 * STEP
    assert bench.shown().shared == 100 * STEP
    assert bench.unit.events["shot"] == 1


def test_low_and_high_are_limited_to_the_integrator_range():
    bench = started(replace(AIDED, window=255))
    t = make_provisional(bench, -(1 << 30))
    aid = bench.aid[t + MOVE + 2][0]
    assert aid.valid and aid.freq == -(1 << 30)
    assert aid.low == aid.freq - (255 << 20)
    bench = Bench(cfg=replace(AIDED, window=255))
    bench.unit.state.valid = 1
    bench.unit.state.freq = (1 << 31) - 100
    bench.run(2)
    assert bench.aid[1][0].high == (1 << 31) - 1


# confirmation and confirmed H


def test_confirmation_needs_marks_in_a_row_in_track():
    bench = Bench()
    track(bench, range(BEAMS), acc={1: 5000, 2: 7000})
    bench.run(2)
    mark(bench, [1, 2])
    bench.run(3)
    assert bench.shown().confirmed_set == [0] * BEAMS

    # an excused miss neither counts nor ends the run, a counted miss ends it
    bench.cycle(frames={2: HfFrame(active=1, lost=1)})
    t = bench.cycle(frames={1: HfFrame(active=1, mark=1), 2: HfFrame(active=1, mark=1)})
    assert bench.shown().confirmed_set == [0, 1, 0, 0]
    state = bench.shown()
    assert (state.valid, state.confirmed, state.freq) == (1, 1, 5000)
    assert bench.unit.read(HF_STATUS) == 0b11 | 0b0010 << 8
    assert bench.unit.read(HF_FREQ) == 5000 >> 12
    assert not bench.status[t].valid


def test_two_beams_confirmed_together_take_the_lower_integrator():
    bench = Bench()
    track(bench, range(BEAMS), acc={0: -9000, 2: 4000, 3: 12000})
    bench.run(2)
    mark(bench, [2, 3])
    bench.run(2)
    mark(bench, [2, 3])
    assert bench.shown().confirmed_set == [0, 0, 1, 1]
    assert bench.shown().freq == 4000


def test_runs_need_track_and_aid():
    bench = Bench()
    bench.beams[0] = idle_beam(ACQUIRE)
    track(bench, [1])
    bench.run(2)
    mark(bench, [0, 1])
    bench.cycle(cfg=HfCfg())
    mark(bench, [0, 1])
    bench.run(2)
    assert bench.shown().confirmed_set == [0] * BEAMS
    mark(bench, [0, 1])
    assert bench.shown().confirmed_set == [0, 1, 0, 0]


def test_confirm_frames_zero_acts_as_one():
    bench = Bench(cfg=replace(AIDED, confirm_frames=0))
    track(bench, [3], acc={3: 77})
    bench.run(2)
    mark(bench, [3])
    assert bench.shown().confirmed_set == [0, 0, 0, 1]


def test_provisional_h_keeps_its_value_when_confirmed():
    bench = started(AIDED)
    make_provisional(bench, 100 * STEP)
    assert bench.shown().freq == 100 * STEP
    bench.beams[0] = idle_beam(TRACK, acc=123456)
    mark(bench, [0])
    bench.run(3)
    assert bench.shown().valid and not bench.shown().confirmed
    mark(bench, [0])
    state = bench.shown()
    assert (state.valid, state.confirmed, state.freq) == (1, 1, 100 * STEP)


def expected_steps(h, targets, shift, count):
    """H after count applies that visit the targets in turn, from an independent loop."""
    values = []
    for index in range(count):
        difference = targets[index % len(targets)] - h
        h += difference // (1 << shift)
        values.append(h)
    return values


@pytest.mark.parametrize("shift", [0, 2, 12])
def test_confirmed_h_steps_toward_the_beam(shift):
    bench = Bench(cfg=replace(AIDED, step_shift=shift))
    track(bench, [1], acc={1: 1 << 24})
    bench.run(2)
    mark(bench, [1])
    bench.beams[1] = idle_beam(TRACK, acc=-(1 << 20) - 3)
    first = bench.cycle(frames={1: HfFrame(active=1, mark=1)})
    assert bench.shown().freq == -(1 << 20) - 3
    bench.beams[1] = idle_beam(TRACK, acc=5_000_001)
    bench.run(40)
    want = expected_steps(-(1 << 20) - 3, [5_000_001], shift, 20)
    # picks in first + 1, first + 3, ..., the new H shows two cycles after its pick
    seen = [bench.status[first + 3 + 2 * k].freq for k in range(19)]
    assert seen == want[:19]
    assert all(value <= 5_000_001 for value in seen)


def test_step_rounds_toward_minus_infinity_and_never_passes():
    bench = Bench(cfg=replace(AIDED, step_shift=3))
    track(bench, [0], acc={0: 100})
    bench.run(2)
    confirm(bench, [0])
    bench.beams[0] = idle_beam(TRACK, acc=95)
    bench.run(60)
    # 95 - 100 = -5, and -5 >>> 3 = -1 each step until H reaches 95
    assert bench.shown().freq == 95
    values = [state.freq for state in bench.status if state.confirmed]
    assert values[0] == 100 and min(values) == 95
    assert sorted(set(values), reverse=True) == [100, 99, 98, 97, 96, 95]


def test_steps_visit_confirmed_beams_in_index_order():
    bench = Bench(cfg=replace(AIDED, step_shift=0))
    track(bench, [0, 2, 3], acc={0: 10, 2: 20, 3: 30})
    bench.run(2)
    mark(bench, [0, 2, 3])
    first = bench.cycle(frames={b: HfFrame(active=1, mark=1) for b in (0, 2, 3)})
    assert bench.shown().freq == 10
    bench.run(12)
    # with a shift of 0 every apply takes H to the picked beam: 0 first, then 2, 3, 0, 2
    seen = [bench.status[first + 3 + 2 * k].freq for k in range(5)]
    assert seen == [10, 20, 30, 10, 20]


# drop of H and return to shared pull-in


def confirmed_bench(beams=(0,), acc=None):
    bench = Bench()
    track(bench, range(BEAMS), acc=acc)
    bench.run(2)
    confirm(bench, beams)
    assert bench.shown().confirmed
    return bench


def test_last_confirmed_lost_drops_h():
    bench = confirmed_bench(acc={0: 4096 * 50})
    t = bench.cycle(frames={0: HfFrame(active=1, lost=1)})
    bench.run(4)
    state = bench.status[t + 1]
    assert (state.valid, state.confirmed, state.freq, state.confirmed_set) == (
        0, 0, 0, [0] * BEAMS)
    assert bench.unit.read(HF_FREQ) == 0
    assert bench.aid[t + 1][1].valid == 1
    assert (bench.aid[t + 2][1].valid, bench.aid[t + 2][1].aid) == (0, 0)
    # the beam whose loss drops H is ordered back with the others
    restarts = [[aid.restart for aid in bench.aid[u]] for u in range(t, t + 4)]
    assert restarts == [[0] * BEAMS, [0] * BEAMS, [1] * BEAMS, [0] * BEAMS]
    assert bench.unit.events["drop_last"] == 1


def test_dropped_h_returns_the_beams_to_shared_pull_in():
    bench = confirmed_bench(acc={0: 4096 * 50})
    t = bench.cycle(frames={0: HfFrame(active=1, lost=1)})
    bench.run(2)
    for b in range(BEAMS):
        bench.beams[b] = idle_beam(PULL_IN)
    u = bench.cycle()
    bench.cycle()
    assert bench.status[u + 1].shared_set == [1] * BEAMS
    assert bench.status[t + 1].shared == 0


def test_loss_at_the_edge_drops_h_and_keeps_the_others():
    bench = confirmed_bench(beams=(0, 1), acc={0: 1000, 1: 1000})
    bench.frames[3] = HfFrame(active=0)
    t = bench.cycle(beams={0: idle_beam(TRACK, acc=1000, at_edge=1)},
                    frames={0: HfFrame(active=1, lost=1)})
    bench.run(3)
    assert bench.status[t + 1].valid == 0
    assert [aid.restart for aid in bench.aid[t + 2]] == [1, 0, 1, 0]
    assert bench.unit.events["drop_edge"] == 1


def test_loss_away_from_the_edge_keeps_h():
    bench = confirmed_bench(beams=(0, 1), acc={0: 1000, 1: 1000})
    t = bench.cycle(frames={0: HfFrame(active=1, lost=1)})
    bench.run(3)
    assert bench.status[t + 1].confirmed == 1
    assert bench.status[t + 1].confirmed_set == [0, 1, 0, 0]
    assert not any(aid.restart for aid in bench.aid[t + 2])


def test_exit_from_track_ends_confirmation():
    bench = confirmed_bench(beams=(0, 1))
    bench.beams[1] = idle_beam(ACQUIRE)
    t = bench.cycle()
    assert bench.shown().confirmed_set == [1, 0, 0, 0]
    assert bench.status[t].confirmed_set == [1, 1, 0, 0]


def test_aid_en_cleared_drops_h():
    bench = confirmed_bench(beams=(0,))
    t = bench.cycle(cfg=replace(AIDED, aid_en=0))
    bench.run(3)
    assert bench.status[t + 1].valid == 0
    assert [aid.restart for aid in bench.aid[t + 2]] == [0, 1, 1, 1]
    assert bench.unit.events["drop_disable"] == 1


def test_aid_en_cleared_while_invalid_clears_without_orders():
    bench = started(replace(AIDED, shot_results=1))
    bench.cycle(beams={0: phasor(1 << 20, 1 << 18)})
    bench.run(MOVE + 1)
    assert bench.shown().shared != 0 and bench.shown().shot == 1
    t = bench.cycle(cfg=HfCfg())
    bench.run(4, cfg=HfCfg())
    assert bench.status[t + 1].shared == 0 and bench.status[t + 1].shot == 0
    assert bench.status[t + 1].shared_set == [0] * BEAMS
    assert not any(aid.restart for row in bench.aid for aid in row)
    assert not any(name.startswith("drop") for name in bench.unit.events)


def test_drop_beats_a_confirmation():
    bench = confirmed_bench(beams=(0,))
    t = bench.cycle(frames={0: HfFrame(active=1, lost=1), 1: HfFrame(active=1, mark=1)})
    bench.run(3)
    # beam 1 had one mark before, so the second would have confirmed it
    assert bench.status[t + 1].confirmed_set == [0] * BEAMS
    assert bench.status[t + 1].valid == 0
    assert bench.aid[t + 2][1].restart == 1


def test_loss_with_a_confirmation_keeps_h_confirmed():
    bench = Bench()
    track(bench, range(BEAMS), acc={0: 300, 1: 900})
    bench.run(2)
    mark(bench, [0])
    bench.run(2)
    mark(bench, [0, 1])
    bench.run(2)
    t = bench.cycle(frames={0: HfFrame(active=1, lost=1), 1: HfFrame(active=1, mark=1)})
    assert bench.status[t].confirmed_set == [1, 0, 0, 0]
    assert bench.shown().confirmed_set == [0, 1, 0, 0]
    assert bench.shown().confirmed == 1


def test_confirmation_beats_the_last_move():
    # beam 2 in TRACK is no member, and its second mark falls in the move cycle
    bench = started(replace(AIDED, shots=1, shot_results=1))
    track(bench, [2], acc={2: 8888})
    mark(bench, [2])
    u = bench.cycle(beams={0: phasor(0, 1 << 20)})
    bench.run(MOVE - 1)
    m = bench.cycle(frames={2: HfFrame(active=1, mark=1)})
    bench.run(3)
    assert m == u + MOVE
    state = bench.status[m + 1]
    assert (state.valid, state.confirmed, state.freq) == (1, 1, 8888)
    # S still moves in the cycle of the confirmation, by a quarter turn at b = 3
    assert state.shared == 1 << 30
    assert "provisional" not in bench.unit.events


# aided limit


def aided_limit_bench(cfg):
    bench = started(cfg)
    make_provisional(bench, 100 * STEP)
    for b in range(BEAMS):
        bench.beams[b] = idle_beam(ACQUIRE)
    return bench


def test_provisional_h_is_dropped_at_the_aided_limit():
    cfg = replace(AIDED, aided_limit=2)
    bench = aided_limit_bench(cfg)
    strobe = {0: HfFrame(active=1, strobe=1)}
    # two frames of 512 strobes of beam 0, the last one reaches the limit
    bench.run(2 * 512 - 1, frames=strobe)
    assert bench.shown().valid
    t = bench.cycle(frames=strobe)
    assert bench.shown().valid == 0
    bench.run(2)
    assert bench.aid[t + 2][0].restart == 1
    assert bench.unit.events["drop_limit"] == 1


def test_a_gap_in_aid_restarts_the_count():
    cfg = replace(AIDED, aided_limit=1)
    bench = aided_limit_bench(cfg)
    strobe = {0: HfFrame(active=1, strobe=1)}
    bench.run(511, frames=strobe)
    bench.cycle(frames={0: HfFrame(active=0)})
    bench.run(511, frames=strobe)
    assert bench.shown().valid


def test_beam_goes_alone_at_the_limit_under_confirmed_h():
    cfg = replace(AIDED, aided_limit=1)
    bench = Bench(cfg=cfg)
    track(bench, [0], acc={0: 50})
    bench.beams[1] = idle_beam(ACQUIRE)
    bench.run(2)
    confirm(bench, [0])
    strobe = {1: HfFrame(active=1, strobe=1)}
    bench.run(511, frames=strobe)
    t = bench.cycle(frames=strobe)
    bench.run(3)
    assert bench.status[t + 1].alone_set == [0, 1, 0, 0]
    assert bench.status[t + 1].valid == 1
    assert (bench.aid[t + 1][1].aid, bench.aid[t + 2][1].aid) == (1, 0)
    assert [aid.restart for aid in bench.aid[t + 2]] == [0, 1, 0, 0]
    assert bench.aid[t + 2][0].aid == 1

    # running alone it is neither aided nor a member, until it is flushed
    bench.beams[1] = idle_beam(PULL_IN)
    bench.run(3)
    assert bench.shown().shared_set == [0] * BEAMS
    bench.cycle(frames={1: HfFrame(active=0)})
    assert bench.shown().alone_set == [0] * BEAMS


def test_confirmation_at_the_limit_wins():
    cfg = replace(AIDED, aided_limit=1, confirm_frames=1)
    bench = aided_limit_bench(cfg)
    bench.beams[0] = idle_beam(TRACK, acc=99)
    bench.run(511, frames={0: HfFrame(active=1, strobe=1)})
    bench.cycle(frames={0: HfFrame(active=1, strobe=1, mark=1)})
    state = bench.shown()
    assert (state.valid, state.confirmed, state.confirmed_set[0]) == (1, 1, 1)
    assert "drop_limit" not in bench.unit.events


def test_frame_length_follows_frame_beats():
    cfg = replace(AIDED, aided_limit=1)
    bench = aided_limit_bench(cfg)
    # frame_beats below 32 acts as 32
    bench.frame_beats = 8
    bench.run(511, frames={0: HfFrame(active=1, strobe=1)})
    assert bench.shown().valid
    bench.cycle(frames={0: HfFrame(active=1, strobe=1)})
    assert not bench.shown().valid


def test_limit_written_below_the_count_hits_at_the_next_frame_end():
    bench = aided_limit_bench(replace(AIDED, aided_limit=16))
    strobe = {0: HfFrame(active=1, strobe=1)}
    bench.run(3 * 512, frames=strobe)
    assert bench.shown().valid
    bench.cfg = replace(AIDED, aided_limit=2)
    bench.run(511, frames=strobe)
    assert bench.shown().valid
    bench.cycle(frames=strobe)
    assert not bench.shown().valid


def test_last_shot_returns_the_shot_number_to_zero():
    bench = started(replace(AIDED, shots=2, shot_results=1, blocks=(3, 5, 6)))
    for index in range(2):
        u = bench.cycle(beams={0: phasor(1 << 20, 1 << 12)})
        bench.run(MOVE + 3)
    state = bench.status[u + MOVE + 1]
    assert (state.valid, state.shot, state.block) == (1, 0, 3)
