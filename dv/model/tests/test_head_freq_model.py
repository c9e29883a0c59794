from dataclasses import replace

import pytest

from bittrue.head_freq import HF_FREQ, HF_SHARED, HF_STATUS, HeadFreq, HfCfg, HfFrame
from bittrue.timing import ACQUIRE, PULL_IN, TRACK, HfBeam

BEAMS = 4
AIDED = HfCfg(aid_en=1, step_shift=12, confirm_frames=2, window=131, aided_limit=16)
STEP = 1 << 12


def idle_beam(state=PULL_IN, acc=0, held=0, at_edge=0):
    return HfBeam(pull_in=int(state == PULL_IN and not held), held=held, at_edge=at_edge,
                  state=state, acc=acc)


def result(step, good=0, acc=0):
    return HfBeam(pull_in=1, state=PULL_IN, result=1, result_good=good, step=step, acc=acc)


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

    def cycle(self, beams=None, frames=None, cfg=None):
        """One cycle; beams and frames map a beam to its input of this cycle only."""
        self.aid.append(self.unit.outputs())
        self.status.append(self.unit.state)
        beam_in = [(beams or {}).get(b, self.beams[b]) for b in range(BEAMS)]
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


@pytest.mark.parametrize("steps, share", [
    ({0: 1000}, (1, 1)),
    ({0: 1000, 2: -333}, (1, 2)),
    ({0: 640, 1: -64, 3: 1}, (21, 64)),
    ({0: 7, 1: 5, 2: -3, 3: 9}, (1, 4)),
])
def test_shared_step_is_scaled_by_the_members(steps, share):
    bench = Bench()
    members = len(steps)
    for b in range(BEAMS):
        if b not in steps:
            bench.beams[b] = idle_beam(ACQUIRE)
    bench.run(2)
    t = bench.cycle(beams={b: result(step) for b, step in steps.items()})
    bench.run(6)
    expected = sum(steps.values()) * STEP * share[0] // share[1]
    assert sum(steps.values()) * STEP * share[0] % share[1] == 0
    assert members == sum(bench.status[t + 1].shared_set)
    # written at the end of t + 4, so status_o shows it in t + 5 and aid_o in t + 6
    assert bench.status[t + 4].shared == 0
    assert bench.status[t + 5].shared == expected
    assert bench.aid[t + 5][0].shared == 0
    assert bench.aid[t + 6][0].shared == expected
    assert bench.unit.read(HF_SHARED) == (expected >> 12) & 0xFFFFF


def test_share_of_three_keeps_the_fraction():
    # 21/64 of an odd step is not a whole NCO LSB, but the integrator word keeps 12 more bits
    bench = Bench()
    bench.beams[3] = idle_beam(ACQUIRE)
    bench.run(2)
    t = bench.cycle(beams={0: result(1)})
    bench.run(6)
    assert bench.status[t + 5].shared == 21 * STEP // 64 == 1344


def test_shared_sum_out_of_range_restarts_from_zero():
    bench = Bench()
    bench.run(2)
    # four results of 2^17 NCO LSB move S by 2^29, and the range ends at 2^30 inclusive
    big = 1 << 17
    for expected in (1 << 29, 1 << 30, 0):
        t = bench.cycle(beams={b: result(big) for b in range(BEAMS)})
        bench.run(6)
        assert bench.status[t + 5].shared == expected


def test_empty_set_zeroes_shared():
    bench = Bench()
    bench.run(2)
    t = bench.cycle(beams={0: result(100)})
    bench.run(6)
    assert bench.status[t + 5].shared == 25 * STEP
    for b in range(BEAMS):
        bench.beams[b] = idle_beam(ACQUIRE)
    t = bench.cycle()
    bench.run(6)
    # the empty set of t reaches S four cycles later
    assert bench.status[t + 4].shared == 25 * STEP
    assert bench.status[t + 5].shared == 0


def test_shared_is_kept_while_every_member_is_held():
    bench = Bench()
    bench.run(2)
    bench.cycle(beams={0: result(400), 1: result(400)})
    bench.run(6)
    assert bench.shown().shared == 200 * STEP
    for b in range(BEAMS):
        bench.beams[b] = idle_beam(held=1)
    t = bench.cycle()
    bench.run(8)
    assert bench.status[t + 1].shared_set == [0] * BEAMS
    assert bench.shown().shared == 200 * STEP

    # a flushed beam is not parked, and S is zeroed in the first cycle with neither
    bench.frames = [HfFrame(active=0) for _ in range(BEAMS)]
    t = bench.cycle()
    bench.run(2)
    assert bench.status[t].shared == 200 * STEP
    assert bench.status[t + 1].shared == 0


# provisional H


def test_lock_makes_provisional_h_from_shared():
    bench = Bench()
    bench.run(2)
    t = bench.cycle(beams={0: result(400), 1: result(-200, good=1)})
    bench.run(8)
    expected = 200 * STEP // 4
    assert not bench.status[t + 4].valid
    state = bench.status[t + 5]
    assert (state.valid, state.confirmed, state.freq, state.shared) == (1, 0, expected, expected)
    assert bench.status[t + 5].shared_set == [1] * BEAMS
    assert bench.status[t + 6].shared_set == [0] * BEAMS
    aid = bench.aid[t + 6][2]
    window = 131 << 20
    assert (aid.aid, aid.valid, aid.freq, aid.low, aid.high) == (
        1, 1, expected, expected - window, expected + window)
    assert not bench.aid[t + 5][2].valid


def test_results_in_flight_after_provisional_h_are_discarded():
    bench = Bench()
    bench.run(2)
    t = bench.cycle(beams={0: result(400, good=1)})
    bench.cycle(beams={1: result(800)})
    bench.cycle(beams={2: result(800)})
    bench.run(8)
    assert bench.status[t + 5].freq == 100 * STEP
    assert bench.shown().freq == 100 * STEP
    assert bench.shown().shared == 100 * STEP


def test_low_and_high_are_limited_to_the_integrator_range():
    bench = Bench(cfg=replace(AIDED, window=255))
    bench.run(2)
    t = bench.cycle(beams={0: result(-(1 << 20), good=1)})
    bench.run(7)
    aid = bench.aid[t + 6][0]
    assert aid.freq == -(1 << 20) * STEP // 4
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
    bench = Bench()
    bench.run(2)
    t = bench.cycle(beams={0: result(400, good=1)})
    bench.run(7)
    assert bench.shown().freq == 100 * STEP
    bench.beams[0] = idle_beam(TRACK, acc=123456)
    mark(bench, [0])
    bench.run(3)
    assert bench.status[t + 9].valid and not bench.status[t + 9].confirmed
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
    bench = Bench()
    bench.run(2)
    bench.cycle(beams={0: result(400)})
    bench.run(6)
    assert bench.shown().shared != 0
    t = bench.cycle(cfg=HfCfg())
    bench.run(4, cfg=HfCfg())
    assert bench.status[t + 1].shared == 0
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


def test_confirmation_beats_a_lock_in_the_pipeline():
    bench = Bench()
    track(bench, [2], acc={2: 8888})
    bench.run(2)
    mark(bench, [2])
    t = bench.cycle(beams={0: result(400, good=1)})
    bench.cycle(frames={2: HfFrame(active=1, mark=1)})
    bench.run(6)
    assert (bench.status[t + 2].confirmed, bench.status[t + 2].freq) == (1, 8888)
    assert (bench.status[t + 5].confirmed, bench.status[t + 5].freq) == (1, 8888)
    assert bench.unit.events.get("lock", 0) == 0
    assert bench.unit.events["lock_ignored"] == 1


# aided limit


def aided_limit_bench(cfg):
    bench = Bench(cfg=cfg, frame_beats=32)
    bench.run(2)
    bench.cycle(beams={0: result(400, good=1)})
    bench.run(6)
    assert bench.shown().valid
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
