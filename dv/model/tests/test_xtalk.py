import math
from pathlib import Path

import numpy as np
import pytest

import float_rx
import xtalk

CASE = str(Path(__file__).resolve().parents[2] / "tests" / "cases" / "pr3443_nominal.json")


def test_crossing_interpolates_in_log_ber():
    points = [{"snr": 15.0, "ber": 1e-2}, {"snr": 17.0, "ber": 1e-4}, {"snr": 16.0, "ber": 1e-3 * 10 ** 0.5}]
    # 10^-2.5 at 16 dB and 10^-4 at 17 dB put 10^-3 two thirds of the way
    assert xtalk.crossing(points) == pytest.approx(16.0 + 1.0 / 3.0)
    assert xtalk.crossing([{"snr": 15.0, "ber": 1e-4}, {"snr": 16.0, "ber": 1e-5}]) is None


def test_reacquisition_average_follows_the_mean_magnitude():
    # a steady magnitude of 5 LSB settles at 16 x 5 / 4 = 20 quarters
    errors = [5.0 if k % 2 else -5.0 for k in range(xtalk.REACQ_FROM + 400)]
    highest, openings = xtalk.reacquisition_average(errors, 0)
    assert highest == pytest.approx(20.0, abs=0.01)
    assert openings == 0

    # two bursts of 12 LSB, each long enough to pass a level of 40 quarters once
    burst = list(errors)
    for start in (xtalk.REACQ_FROM + 100, xtalk.REACQ_FROM + 300):
        burst[start:start + 40] = [12.0] * 40
    highest, openings = xtalk.reacquisition_average(burst, 40)
    assert 40.0 <= highest <= 48.0
    assert openings == 2

    # magnitudes are clipped at 63 as in the beam
    highest, _ = xtalk.reacquisition_average([1000.0] * (xtalk.REACQ_FROM + 400), 0)
    assert highest == pytest.approx(16 * 63 / 4, rel=1e-3)


def row(name, snr, ber, **fields):
    values = dict(name=name, snr=snr, ber=ber, beam=1, cancel="canceller T" in name,
                  xtalk_db=None if "no crosstalk" in name else -16.0, slips=0, exits=0,
                  lock_strobe=500, converged=6000)
    values.update(fields)
    return values


def test_verdicts_judge_gap_slips_and_exits():
    good = [row("inner, no crosstalk", 15.0, 2e-3), row("inner, no crosstalk", 16.0, 5e-4),
            row("inner, canceller T=5", 15.0, 3e-3), row("inner, canceller T=5", 16.0, 6e-4)]
    found = xtalk.verdicts(good, [5])
    assert [met for _, met in found] == [True, True, True]

    slipped = good + [row("inner, canceller off", 15.0, 1e-2, slips=1)]
    assert not xtalk.verdicts(slipped, [5])[-1][1]
    left = good + [row("beam 0, canceller off", 15.0, 1e-2, exits=2)]
    assert not xtalk.verdicts(left, [5])[-1][1]
    late = [dict(r, converged=25000) if r["cancel"] else r for r in good]
    assert not xtalk.verdicts(late, [5])[1][1]

    # the gap is the difference of the two interpolated crossings
    wide = good[:2] + [row("inner, canceller T=5", 16.0, 2e-3), row("inner, canceller T=5", 17.0, 5e-4)]
    text, met = xtalk.verdicts(wide, [5])[0]
    assert not met and "+1.00 dB" in text


@pytest.mark.long
def test_inner_beam_holds_track_with_the_crosstalk_settings():
    """Inner beam at -16 dB per neighbour and 17 dB: the reset lock settings leave TRACK and
    slip, the settings of the crosstalk channel do neither."""
    base = dict(case=CASE, beam=1, snr=17.0, bits=40000, xtalk_db=-16.0, cancel=False, taps=5,
                mu=2.0 ** -21, oracle=False)
    reset = dict(ph_lock_thr=128, ph_exit_thr=128, ph_exit_shift=5, fd_grid_thr=128,
                 kp_trk_shift=5, ki_trk_shift=12, reacq_level=0)
    before = xtalk.run_point(dict(base, lock=reset))
    after = xtalk.run_point(dict(base, lock=xtalk.LOCK_SETTINGS))
    assert before["exits"] + before["slips"] > 0
    assert after["lock_strobe"] >= 0
    assert after["exits"] == 0 and after["slips"] == 0
    assert after["counted"] > 30000
    assert not math.isnan(after["ber"]) and after["ber"] < before["ber"]


def test_noise_does_not_enter_track_with_the_crosstalk_settings():
    """After the signal gives way to noise the loop must leave TRACK and stay out of it, as
    the errors of noise are spread evenly over the bit."""
    from test_float_rx import locked_then_noise

    z, switch = locked_then_noise(bits=30000)
    params = xtalk.receiver_params(xtalk.LOCK_SETTINGS)
    _, times, _, _, exits, entries = float_rx.recover_timing(z, params, np.zeros(z.size, bool),
                                                             0.0, 2)
    assert exits and times[exits[0]] > switch
    assert [k for k in entries if times[k] > switch] == []
