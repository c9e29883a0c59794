import math
from dataclasses import replace

import numpy as np
import pytest

import channel


def head(**fields):
    values = dict(bits=12000, seed=9, snr_db=25.0, tracks=4, xtalk_db=-16.0, xtalk_width=1.3,
                  xtalk_sign=-1.0, track_rates=[0.001, -0.001, 0.0005, 0.0, -0.0008, 0.001],
                  xtalk_skew=[[-2.0, 3.0], [-3.25, 5.5], [4.0, -6.75], [7.5, -1.0]])
    values.update(fields)
    return channel.ChannelParams(**values)


def test_each_beam_reads_its_own_track():
    params = head()
    cases = channel.synthesize_tracks(params)
    assert [case.track for case in cases] == [0, 1, 2, 3]
    for beam, case in enumerate(cases):
        own = channel.synthesize(channel.track_params(params, beam))
        leak = sum(case.crosstalk.values())
        np.testing.assert_allclose(case.samples - leak, own.samples, rtol=0, atol=1e-9)
        assert np.array_equal(case.bits, own.bits)

    # independent data and sync positions on every track
    starts = {int(case.syncs[0]) for case in cases}
    assert len(starts) == 4
    assert np.mean(cases[0].bits[:8000] == cases[1].bits[:8000]) < 0.7


def test_no_coupling_gives_the_single_track_waveform():
    params = head(xtalk_db=None)
    for beam, case in enumerate(channel.synthesize_tracks(params)):
        own = channel.synthesize(channel.track_params(params, beam))
        assert not case.crosstalk
        assert np.array_equal(case.samples, own.samples)
        assert np.array_equal(case.clean, own.clean)

    # beam 0 at the base rate is the plain case with the head's seed
    params = replace(params, track_rates=None)
    plain = replace(params, tracks=None, track_rates=None, xtalk_db=None, xtalk_skew=None,
                    xtalk_width=1.0, xtalk_sign=1.0)
    assert np.array_equal(channel.synthesize_tracks(params)[0].samples,
                          channel.synthesize(plain).samples)


def test_outer_beams_see_the_tracks_outside_the_band():
    cases = channel.synthesize_tracks(head())
    assert sorted(cases[0].crosstalk) == [-1, 1]
    assert sorted(cases[1].crosstalk) == [0, 2]
    assert sorted(cases[3].crosstalk) == [2, 4]
    outside = channel.track_params(head(), -1)
    assert outside.seed > 0 and outside.seed not in {case.params.seed for case in cases}
    assert np.std(cases[0].crosstalk[-1]) > 1.0 and np.std(cases[3].crosstalk[4]) > 1.0


@pytest.mark.parametrize("width", [1.0, 1.3])
def test_coupling_level_on_long_runs(width):
    """The mark's runs of 12 settle the crosstalk step, whose level is the coupling times the
    amplitude. The tolerance is the unsettled tail of the wider response at 5 bits from each
    edge, plus half a bit of rate drift."""
    params = head(snr_db=None, xtalk_width=width, xtalk_db=-16.0)
    case = channel.synthesize_tracks(params)[1]
    source = channel.track_params(params, 2)
    neighbour = channel.synthesize(source)
    skew = case.skews[2]
    sigma = source.pw50_bits * width / (2.0 * math.sqrt(2.0 * math.log(2.0)))
    tolerance = 2.0 * 0.5 * math.erfc(5.0 / (sigma * math.sqrt(2.0))) + 1e-3
    expected = params.xtalk_sign * 10.0 ** (params.xtalk_db / 20.0) * params.amplitude

    levels = []
    for start in neighbour.syncs:
        for run_start, value in ((4, -1.0), (16, 1.0)):
            middle = neighbour.bit_time(start + run_start + 6) + skew * case.samples_per_bit
            index = int(round(middle))
            if 0 <= index < case.samples.size:
                levels.append(case.crosstalk[2][index] / value)
    levels = np.array(levels)
    assert levels.size > 10
    assert np.all(np.abs(levels - expected) <= tolerance * abs(expected))


@pytest.mark.parametrize("skew", [-6.75, 0.5, 7.25])
def test_skew_by_cross_correlation(skew):
    params = head(snr_db=None, xtalk_width=1.0, xtalk_sign=1.0, track_rates=None,
                  xtalk_skew=[[0.0, skew]])
    case = channel.synthesize_tracks(params)[1]
    neighbour = channel.synthesize(channel.track_params(params, 2))
    leak = case.crosstalk[2]
    reference = neighbour.clean[:leak.size] - neighbour.clean.mean()
    lags = np.arange(-40, 41)
    inner = slice(100, leak.size - 100)
    score = np.array([np.dot(leak[inner], np.roll(reference, lag)[inner]) for lag in lags])
    peak = int(np.argmax(score))
    bend = (score[peak - 1] - score[peak + 1]) / (2.0 * (score[peak - 1] - 2 * score[peak] + score[peak + 1]))
    measured = (lags[peak] + bend) / case.samples_per_bit
    assert measured == pytest.approx(skew, abs=0.05)


def test_multi_track_files(tmp_path):
    params = head(bits=3000)
    cases = channel.synthesize_tracks(params)
    for case in cases:
        channel.write_case(case, tmp_path / f"beam{case.track}")
    for beam in range(4):
        meta = (tmp_path / f"beam{beam}.json").read_text()
        assert f'"track": {beam}' in meta
        wave = np.loadtxt(tmp_path / f"beam{beam}.wave")
        np.testing.assert_allclose(wave.reshape(-1), cases[beam].samples, atol=6e-5)


def test_bad_track_settings_are_refused():
    with pytest.raises(ValueError):
        channel.synthesize_tracks(head(track_rates=[0.0, 0.0]))
    with pytest.raises(ValueError):
        channel.synthesize_tracks(head(xtalk_skew=[[0.0, 1.0], [0.0, 1.0]]))
    with pytest.raises(ValueError):
        channel.ChannelParams.from_dict({"tracks": 4, "crosstalk": -16})
