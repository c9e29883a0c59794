from dataclasses import replace

import numpy as np
import pytest

import channel
import float_rx


def pr_levels(bits, taps):
    padded = np.concatenate((np.zeros(len(taps) - 1, dtype=int), bits))
    return np.array([float_rx.target_levels(taps, padded[k + len(taps) - 1::-1][:len(taps)])
                     for k in range(bits.size)])


def rll_bits(seed, count):
    rng = np.random.default_rng(seed)
    return np.repeat(rng.integers(0, 2, -(-count // 3)), 3)[:count]


def synthetic(gain, leak, count=6000):
    taps = float_rx.target_taps(float_rx.ReceiverParams())
    own = pr_levels(rll_bits(1, count), taps)
    reference = pr_levels(rll_bits(2, count), taps)
    return gain * own + leak * reference, reference


def fast(**fields):
    return float_rx.ReceiverParams(lms_mu=2.0 ** -19, lms_leak=0.0, xtc_mu=2.0 ** -19,
                                   xtc_leak=0.0, **fields)


def test_update_signs_descend_one_error():
    """A gain error and a leak of 0.2 have one exact solution, a post-equalizer of dc gain
    1 / 1.1 and a canceller of dc gain 0.2 / 1.1. The dc gains are checked because the
    target's null at half the bit rate leaves that mode of the taps unconverged."""
    samples, reference = synthetic(1.1, 0.2)
    hold = np.zeros(samples.size, dtype=bool)
    _, _, lms, coef, _ = float_rx.detect(samples, fast(), hold, [(reference, hold)])
    assert lms.sum() == pytest.approx(1.0 / 1.1, abs=0.01)
    assert coef[0].sum() == pytest.approx(0.2 / 1.1, abs=0.01)
    assert int(np.argmax(coef[0])) == 2


@pytest.mark.parametrize("skew", [-4, 3])
def test_skew_moves_the_window(skew):
    samples, reference = synthetic(1.0, 0.2)
    shifted = np.roll(reference, -skew)
    hold = np.zeros(samples.size, dtype=bool)
    coef = float_rx.detect(samples, fast(xtc_skew=(skew,)), hold, [(shifted, hold)])[3][0]
    assert coef.sum() == pytest.approx(0.2, abs=0.01)
    centroid = np.dot(np.arange(coef.size), coef) / coef.sum()
    assert centroid == pytest.approx(2.0, abs=0.1)


def test_silent_or_held_neighbour_keeps_zero_taps():
    samples, reference = synthetic(1.0, 0.2, count=3000)
    hold = np.zeros(samples.size, dtype=bool)
    alone = float_rx.detect(samples, fast(), hold)

    # a silent neighbour leaves the taps and the decisions untouched
    found = float_rx.detect(samples, fast(), hold, [(np.zeros(samples.size), hold)])
    assert np.array_equal(found[3][0], np.zeros(5))
    assert np.array_equal(found[0], alone[0])

    # so does a neighbour in its own hold, or subtraction switched off
    held = np.ones(samples.size, dtype=bool)
    assert np.array_equal(float_rx.detect(samples, fast(), hold, [(reference, held)])[3][0],
                          np.zeros(5))
    off = fast(xtc_subtract=False)
    found = float_rx.detect(samples, off, hold, [(reference, hold)])
    assert np.array_equal(found[3][0], np.zeros(5))
    assert np.array_equal(found[0], alone[0])


def test_canceller_lowers_the_crosstalk_at_the_detector():
    params = channel.ChannelParams(bits=14000, seed=12, snr_db=24.0, tracks=3, xtalk_db=-22.0,
                                   xtalk_width=1.3, xtalk_sign=-1.0, xtalk_skew=[[-1.6, 2.3]],
                                   track_rates=[0.0, 0.0005, -0.0005, 0.0, 0.001])
    cases = channel.synthesize_tracks(params)
    receiver = float_rx.ReceiverParams(xtc_mu=2.0 ** -19, xtc_skew=(-2, 2))
    plain = float_rx.receive(cases[1], receiver)
    cancelled = float_rx.receive(cases[1], receiver, [cases[0], cases[2]])
    tail = slice(8000, 13000)
    before = np.mean(plain.residual[tail] ** 2)
    after = np.mean(cancelled.residual[tail] ** 2)
    assert after < before * 10.0 ** -0.6

    errors_plain = float_rx.count_errors(cases[1].bits, plain.bits, 6000)
    errors_cancelled = float_rx.count_errors(cases[1].bits, cancelled.bits, 6000)
    assert errors_cancelled[2] == 0
    assert errors_cancelled[0] <= errors_plain[0]


def test_outer_beam_keeps_taps_for_its_inner_neighbour_only():
    params = channel.ChannelParams(bits=4000, seed=13, snr_db=24.0, tracks=2, xtalk_db=-22.0)
    cases = channel.synthesize_tracks(params)
    result = float_rx.receive(cases[0], float_rx.ReceiverParams(), [None, cases[1]])
    assert len(result.xtc_coef) == 1
    assert np.any(result.xtc_coef[0] != 0.0)


def test_plain_receiver_is_unchanged_by_an_empty_neighbour_list():
    params = channel.ChannelParams(bits=9000, seed=21, snr_db=20.0)
    case = channel.synthesize(params)
    receiver = float_rx.ReceiverParams()
    first = float_rx.receive(case, receiver)
    second = float_rx.receive(case, receiver, [None, None])
    assert np.array_equal(first.bits, second.bits)
    assert np.array_equal(first.lms_coef, second.lms_coef)
    assert first.residual is None and first.xtc_coef is None
