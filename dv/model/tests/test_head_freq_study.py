from dataclasses import replace
from pathlib import Path

import numpy as np

import channel
import float_rx
import head_freq
import xtalk

CASE = Path(__file__).resolve().parents[2] / "tests/cases/pr3443_nominal.json"


def head(snr, bits, crosstalk=True, seed=1):
    params = head_freq.study_params(channel.load_params(CASE), seed, snr, 4, bits)
    if not crosstalk:
        params = replace(params, xtalk_db=None)
    return channel.synthesize_tracks(params)


def window_results(case, receiver, rate_error):
    """Window results of the run-length detector of one beam whose NCO period is held at a
    given bit-rate error, as a member of the shared set would see them."""
    coef = float_rx.design_preeq(case.params, receiver)
    z, hold = float_rx.front(case, receiver, coef)
    freq = case.samples_per_bit / (1.0 + rate_error) - 4.0
    port = head_freq.BeamPort(member=True, shared=freq)
    loop = float_rx.timing_loop(z, receiver, hold[:z.size], 0.0, 2, None, port)
    for _ in loop:
        port.member, port.shared = True, freq
    drift = case.samples_per_bit - (4.0 + freq)
    return np.array([item[0] for item in port.results[4:]]), drift


def detector_gain(cases):
    receiver = xtalk.receiver_params(dict(xtalk.LOCK_SETTINGS, fd_win_shift=6))
    gains = []
    for rate_error in (-0.01, 0.01):
        values, drift = window_results(cases[1], receiver, rate_error)
        assert values.size > 50
        gains.append(np.mean(values) / drift)
    return gains


def test_window_result_follows_the_offset_without_crosstalk():
    gains = detector_gain(head(26.0, 8000, crosstalk=False))
    assert all(0.6 <= gain <= 1.4 for gain in gains), gains


def test_window_result_follows_the_offset_under_crosstalk():
    # the drift per strobe comes from the track's own bit period, not from the loop
    gains = detector_gain(head(15.0, 8000))
    assert all(0.6 <= gain <= 1.4 for gain in gains), gains


def test_shared_pull_in_ends_within_the_window_under_crosstalk():
    cases = head(15.0, 6000)
    receiver = xtalk.receiver_params(dict(xtalk.LOCK_SETTINGS, fd_win_shift=6))
    settings = head_freq.HeadSettings(aid_en=True)
    run = head_freq.run_head(cases, receiver, settings)
    found = [event for event in run["unit"].events if event["kind"] == "provisional"]
    assert found, "the shared estimate never locked"
    width = settings.window * head_freq.WINDOW_UNIT
    errors = [case.samples_per_bit - 4.0 - found[0]["value"] for case in cases]
    assert max(abs(error) for error in errors) <= width, errors


def test_phasor_shots_bring_h_within_the_window():
    cases = head(21.0, 3600)
    receiver = xtalk.receiver_params(dict(xtalk.LOCK_SETTINGS, **xtalk.HEAD_TIMING))
    settings = head_freq.HeadSettings(**xtalk.HEAD_SETTINGS)
    run = head_freq.run_head(cases, receiver, settings)
    found = [event for event in run["unit"].events if event["kind"] == "provisional"]
    assert found, "the shots never ended"
    width = settings.window * head_freq.WINDOW_UNIT
    errors = [case.samples_per_bit - 4.0 - found[0]["value"] for case in cases]
    assert max(abs(error) for error in errors) <= width, errors


def phasor_gain(case, front, receiver, rate_error):
    """Drift per strobe from the summed phasor products of every window of one member whose
    NCO period is held at a given bit-rate error, over the track's own drift."""
    z, hold = front
    freq = case.samples_per_bit / (1.0 + rate_error) - 4.0
    port = head_freq.BeamPort(member=True, shared=freq, block_shift=receiver.fd_block_shift)
    loop = float_rx.timing_loop(z, receiver, hold[:z.size], 0.0, 2, None, port)
    for _ in loop:
        port.member, port.shared = True, freq
    results = port.results[2:]
    assert len(results) > 10
    total = sum(item[2] for item in results)
    drift = case.samples_per_bit - (4.0 + freq)
    return np.angle(total) / (2.0 * np.pi) * results[-1][3] / drift


def test_phasor_products_follow_the_offset_in_fixed_point():
    # the phase over a nominal period of 4 samples gives a gain of 4 / period, a few percent
    # off one at these offsets
    case = head(26.0, 5000, crosstalk=False)[1]
    receiver = xtalk.receiver_params(xtalk.LOCK_SETTINGS)
    front = float_rx.front(case, receiver, float_rx.design_preeq(case.params, receiver))
    for fixed, shift, rate_error in ((True, 3, -0.025), (True, 3, 0.025), (True, 4, 0.02),
                                     (False, 4, -0.02)):
        receiver = xtalk.receiver_params(dict(xtalk.LOCK_SETTINGS, fd_win_shift=8,
                                              fd_block_shift=shift, fd_phasor_fixed=fixed))
        gain = phasor_gain(case, front, receiver, rate_error)
        assert 0.9 <= gain <= 1.1, (fixed, shift, rate_error, gain)


def test_pull_in_reset_values_bring_h_within_the_window_by_bit_800():
    # three shots of one window per member, each move limited to the pull-in range
    cases = head(21.0, 1200)
    for fixed in (False, True):
        variant = head_freq.phasor(fixed=fixed, **head_freq.PULL_RESET)
        receiver = xtalk.receiver_params(dict(xtalk.LOCK_SETTINGS, **variant["timing"]))
        settings = head_freq.HeadSettings(**variant["head"])
        run = head_freq.run_head(cases, receiver, settings)
        found = [event for event in run["unit"].events if event["kind"] == "provisional"]
        assert found, "the shots never ended"
        assert head_freq.bit_of(cases[0], found[0]["cycle"] * 2) <= 800
        width = settings.window * head_freq.WINDOW_UNIT
        errors = [case.samples_per_bit - 4.0 - found[0]["value"] for case in cases]
        assert max(abs(error) for error in errors) <= width, (fixed, errors)
