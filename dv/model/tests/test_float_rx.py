import numpy as np

import channel
import float_rx


def run(snr_db, bits=9000, freq_offset=0.0):
    params = channel.ChannelParams(bits=bits, seed=21, snr_db=snr_db, freq_offset=freq_offset)
    return float_rx.ber_point(params, float_rx.ReceiverParams(), skip=3000)


def test_clean_channel_is_error_free():
    point = run(30.0, freq_offset=0.015)
    assert point["lock_strobe"] >= 0
    assert point["bits"] >= 4000
    assert point["errors"] == 0
    assert point["slips"] == 0


def test_ber_degrades_with_noise():
    good = run(22.0)
    poor = run(13.0)
    assert poor["bits"] >= 4000
    assert poor["ber"] > 1e-3
    assert poor["ber"] > 10 * max(good["ber"], 1e-5)


def test_trellis_levels_and_pruning():
    states, branches = float_rx.trellis(np.array([3, 4, 4, 3.0]), 3)
    assert states == 8
    levels = sorted({level for _, _, _, level in branches})
    assert levels == [-56, -32, 0, 32, 56]


def test_lost_bit_costs_its_errors_and_not_a_block():
    rng = np.random.default_rng(5)
    sent = np.repeat(rng.integers(0, 2, 4000), 3)
    detected = np.delete(sent, 6000)
    errors, total, slips = float_rx.count_errors(sent, detected, 1000)
    assert slips == 1
    assert 1 <= errors <= 3
    assert total >= detected.size - 1000 - 2 * 128


def test_random_errors_are_counted_once():
    rng = np.random.default_rng(6)
    sent = np.repeat(rng.integers(0, 2, 4000), 3)
    detected = sent.copy()
    flips = rng.choice(np.arange(1500, 11000), 40, replace=False)
    detected[flips] ^= 1
    errors, total, slips = float_rx.count_errors(sent, detected, 1000)
    assert slips == 0 and errors == 40


def test_coasts_through_a_dropout_without_slip():
    params = channel.ChannelParams(bits=12000, seed=19, snr_db=22, freq_offset=0.01, defects=[
        {"type": "dropout", "start": 7000, "length": 1000, "depth": 0.1, "onset": 16}])
    point = float_rx.ber_point(params, float_rx.ReceiverParams(), skip=3000)
    assert point["slips"] == 0
    assert point["errors"] < 600


def test_realignment_by_a_frame_is_found():
    rng = np.random.default_rng(7)
    sent = np.repeat(rng.integers(0, 2, 6000), 3)
    detected = np.delete(sent, np.arange(6000, 6700))
    errors, total, slips = float_rx.count_errors(sent, detected, 1000)
    assert slips == 1
    assert 700 <= errors <= 700 + 40
