import math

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


def test_strobe_rate_at_4x_and_8x():
    for mode, lanes_per_word in ((0, 2), (1, 1)):
        model = tm.Timing()
        strobes = 0
        cycles = 4000
        for _ in range(cycles):
            _, _, _, mu, _ = model.step(Lanes(valid=1, mode=mode), cfg=tm.TimingCfg(timing_en=0))
            strobes += mu is not None
        assert strobes == cycles * lanes_per_word // 4


def ramp_lanes(t, delta=0):
    phase = 2 * math.pi * (2 * t) / 24.0
    sample0 = int(round(60 * math.sin(phase))) + delta
    sample1 = int(round(60 * math.sin(phase + 2 * math.pi / 24.0)))
    return Lanes(valid=1, mode=0, sample0=sample0, sample1=sample1)


def test_loop_latency_five_cycles_from_lanes():
    cfg = tm.TimingCfg(fd_en=0, pd_amp_thr=4)
    first, second = tm.Timing(), tm.Timing()
    changed = None
    for t in range(600):
        # sample 0 of word 498 sits on a zero crossing, moving it moves the crossing
        perturbed = t == 498
        a = first.step(ramp_lanes(t), cfg=cfg)
        b = second.step(ramp_lanes(t, delta=-20 if perturbed else 0), cfg=cfg)
        if t >= 498 and changed is None and a[2] != b[2]:
            changed = t
    assert first.state != tm.PULL_IN
    assert changed == 498 + 5
