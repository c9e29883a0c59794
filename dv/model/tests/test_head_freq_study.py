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
