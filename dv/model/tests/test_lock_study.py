from types import SimpleNamespace

import numpy as np

import lock_study


def track(bits=3000, period=4.0):
    return SimpleNamespace(bits=np.zeros(bits, dtype=np.int8),
                           bit_time=lambda index: 1.5 + np.asarray(index) * period)


def test_slips_count_a_lost_and_a_gained_strobe():
    case = track()
    rng = np.random.default_rng(3)
    times = 1.5 + 4.0 * np.arange(2900) + rng.normal(0.0, 0.3, 2900)
    # strobe 1000 is lost and strobe 2000 doubled
    times = np.concatenate((times[:1000], times[1001:2000], [times[2000] - 2.0], times[2000:]))
    count, where = lock_study.slips(case, times, 1, 0)
    assert count == 2
    assert abs(where[0] - 1001) <= 1 and abs(where[1] - 1999) <= 2


def test_slips_ignore_phase_noise_and_count_decimated_strobes():
    case = track(period=8.0)
    rng = np.random.default_rng(4)
    times = (1.5 + 8.0 * np.arange(2900) + rng.normal(0.0, 1.2, 2900)) / 2
    assert lock_study.slips(case, times, 2, 0) == (0, [])


def test_pass_rates_of_sums():
    # alternating errors of one sample cancel in every sum of two or more
    errors = np.tile([1.0, -1.0], 500)
    rates = lock_study.pass_rates(errors)
    assert rates[0][128] == 0.0 and rates[0][150] == 1.0
    assert rates[1][48] == 1.0 and rates[3][48] == 1.0


def test_wrap_keeps_errors_inside_the_bit():
    wrapped = lock_study.wrap(np.array([-2.5, -2.0, 1.9, 2.0, 6.1]))
    assert np.allclose(wrapped, [1.5, -2.0, 1.9, -2.0, -1.9])
