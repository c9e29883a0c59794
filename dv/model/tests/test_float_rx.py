import functools
from dataclasses import replace

import numpy as np
import pytest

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


@functools.lru_cache
def locked_then_noise(seed=23, switch_bit=9000, bits=14000):
    """Pre-equalized 4x lanes of a 30 dB channel whose signal gives way to noise at
    switch_bit, and the first sample of the noise."""
    params = channel.ChannelParams(bits=bits, seed=seed, snr_db=30.0)
    case = channel.synthesize(params)
    receiver = float_rx.ReceiverParams()
    coef = float_rx.design_preeq(params, receiver)
    z, _ = float_rx.front(case, receiver, coef)
    switch = 2 * int(case.bit_time(switch_bit) // 2)
    rng = np.random.default_rng(seed)
    z = z.copy()
    z[switch:] = rng.normal(0.0, 20.0, z.size - switch)
    z.flags.writeable = False
    return z, switch


def used_crossings(z, first, last, threshold):
    """Words of two samples from sample first to last with exactly one qualified sign change,
    counting the pair across the word boundary."""
    count = 0
    for start in range(first, last, 2):
        qualified = 0
        for a, b in ((z[start - 1], z[start]), (z[start], z[start + 1])):
            if (a >= 0.0) != (b >= 0.0) and abs(a - b) >= threshold:
                qualified += 1
        count += qualified == 1
    return count


@pytest.mark.parametrize("exit_thr, shift", [(128, 5), (128, 7), (150, 7), (150, 8)])
def test_loss_of_lock_leaves_track_within_the_stated_span(exit_thr, shift):
    z, switch = locked_then_noise()
    params = float_rx.ReceiverParams(ph_exit_thr=exit_thr / 128, ph_exit_shift=shift)
    hold = np.zeros(z.size, dtype=bool)
    _, times, _, lock, exits, _ = float_rx.recover_timing(z, params, hold, 0.0, 2)
    assert 0 <= lock and times[lock] < switch - 4000
    assert exits, "TRACK not left after the signal was lost"
    assert times[exits[0]] > switch

    # from the ceiling the counter falls by at most 2 per crossing
    ceiling = (1 << shift) - 1
    used = used_crossings(z, switch, int(times[exits[0]]), params.pd_amp_thr)
    assert ceiling // 2 <= used <= 1.5 * ceiling / (2 - 3 * exit_thr / 256)


def test_exit_test_has_its_own_threshold():
    params = channel.ChannelParams(bits=12000, seed=25, snr_db=22.0)
    case = channel.synthesize(params)
    narrow = float_rx.receive(case, float_rx.ReceiverParams(ph_exit_thr=0.05))
    wide = float_rx.receive(case, float_rx.ReceiverParams())
    assert 0 <= narrow.lock_strobe and 0 <= wide.lock_strobe
    assert narrow.track_exits and not wide.track_exits


def test_off_grid_test_has_its_own_threshold():
    params = channel.ChannelParams(bits=6000, seed=27, snr_db=25.0, freq_offset=0.01)
    case = channel.synthesize(params)
    receiver = float_rx.ReceiverParams()
    coef = float_rx.design_preeq(params, receiver)
    z, hold = float_rx.front(case, receiver, coef)
    hold = hold[:z.size]

    # every residual lies off a grid of zero width, so no window is clean
    found = [float_rx.recover_timing(z, replace(receiver, fd_grid_thr=grid, ph_lock_thr=entry),
                                     hold, 0.0, 2)[3]
             for grid, entry in ((0.0, 1.0), (1.0, 0.0), (1.0, 1.0))]
    assert found[0] < 0
    assert found[1] >= 0 and found[2] >= 0


def test_ceiling_is_clamped_to_its_range():
    z, _ = locked_then_noise()
    hold = np.zeros(z.size, dtype=bool)
    runs = [float_rx.recover_timing(z, float_rx.ReceiverParams(ph_exit_shift=shift), hold,
                                    0.0, 2)[4]
            for shift in (0, 5, 10, 15)]
    assert runs[0] == runs[1]
    assert runs[2] == runs[3]
    assert runs[2][0] > runs[1][0]



def counter_states(crossings, params):
    """State of each used crossing from its error alone: a second account of the lock
    counter and its two thresholds."""
    ceiling = (1 << min(max(params.ph_exit_shift, 5), 10)) - 1
    state, count = crossings[0][0], 0
    states = []
    for _, _, error in crossings:
        states.append(state)
        threshold = params.ph_exit_thr if state == float_rx.TRACK else params.ph_lock_thr
        if abs(error) < threshold:
            count = min(count + 1, ceiling if state == float_rx.TRACK else 31)
        else:
            count = max(count - 2, 0)
        if state == float_rx.ACQUIRE and count == 31:
            state, count = float_rx.TRACK, ceiling
        elif state == float_rx.TRACK and count == 0:
            state = float_rx.ACQUIRE
    return states


@pytest.mark.parametrize("entry, exit_thr, shift", [(1.0, 1.0, 5), (1.25, 1.0, 7),
                                                    (1.0, 1.25, 6)])
def test_recorded_crossings_drive_the_lock_counter(entry, exit_thr, shift):
    z, _ = locked_then_noise()
    params = float_rx.ReceiverParams(ph_lock_thr=entry, ph_exit_thr=exit_thr,
                                     ph_exit_shift=shift)
    crossings = []
    _, _, _, lock, exits, entries = float_rx.recover_timing(z, params, np.zeros(z.size, bool),
                                                            0.0, 2, crossings)
    assert lock >= 0 and exits and entries
    assert [state for state, _, _ in crossings] == counter_states(crossings, params)
