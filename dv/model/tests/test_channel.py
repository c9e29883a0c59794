import numpy as np
import pytest

import channel


def internal_runs(bits):
    runs = channel.run_lengths(bits)
    return runs[1:-1]


@pytest.mark.parametrize("min_run, max_run", [(3, 9), (2, 8)])
def test_run_length_limit(min_run, max_run):
    params = channel.ChannelParams(bits=40000, seed=11, min_run=min_run, max_run=max_run,
                                   snr_db=None)
    case = channel.synthesize(params)
    runs = internal_runs(case.bits)
    assert runs.min() == min_run
    sync_runs = channel.runs_of(params.sync_pattern)

    # runs longer than the data limit only occur inside the sync marks
    long_runs = set(runs[runs > max_run].tolist())
    assert long_runs <= set(sync_runs.tolist())


def test_sync_placement():
    params = channel.ChannelParams(bits=10000, seed=3, frame_len=512, first_sync=100, snr_db=None)
    case = channel.synthesize(params)
    pattern = np.array([int(c) for c in params.sync_pattern])
    assert case.syncs[0] == 100
    assert np.all(np.diff(case.syncs) == 512)
    for start in case.syncs:
        assert np.array_equal(case.bits[start:start + pattern.size], pattern)

    # the mark appears nowhere else
    hits = [i for i in range(case.bits.size - pattern.size)
            if np.array_equal(case.bits[i:i + pattern.size], pattern)]
    assert hits == case.syncs.tolist()


def test_snr_and_white_noise():
    params = channel.ChannelParams(bits=60000, seed=5, snr_db=20.0, amplitude=40.0)
    case = channel.synthesize(params)
    noise = case.samples - case.clean
    band_sigma = 40.0 / 10 ** (20.0 / 20.0)
    measured = np.sqrt(np.mean(noise ** 2) / case.samples_per_bit)
    assert measured == pytest.approx(band_sigma, rel=0.03)

    spectrum = np.abs(np.fft.rfft(noise)) ** 2
    quarter = spectrum.size // 4
    low, high = spectrum[1:quarter].mean(), spectrum[3 * quarter:].mean()
    assert low == pytest.approx(high, rel=0.1)


def test_gaussian_pw50():
    params = channel.ChannelParams(bits=200, seed=1, snr_db=None, pw50_bits=2.5, phase=0.0,
                                   frame_len=1024, first_sync=100, amplitude=1.0)
    grid, step = channel.step_table(params, 4.0)
    pulse = np.gradient(step, grid)
    above = grid[pulse >= pulse.max() / 2]
    assert above[-1] - above[0] == pytest.approx(2.5 * 4.0, rel=0.01)


def test_braat_hopkins_band_limit():
    params = channel.ChannelParams(bits=20000, seed=2, snr_db=None, response="braat_hopkins",
                                   cutoff_per_bit=0.3)
    case = channel.synthesize(params)
    spectrum = np.abs(np.fft.rfft(case.clean - case.clean.mean())) ** 2
    freq = np.fft.rfftfreq(case.clean.size) * case.samples_per_bit
    inside = spectrum[(freq > 0) & (freq < 0.3)].sum()
    outside = spectrum[freq > 0.36].sum()
    assert outside < 1e-3 * inside


def test_frequency_offset_and_length():
    params = channel.ChannelParams(bits=20000, seed=4, snr_db=None, freq_offset=0.02, osr=8)
    case = channel.synthesize(params)
    assert case.samples_per_bit == pytest.approx(8 / 1.02)
    assert case.samples.size == pytest.approx(20000 * 8 / 1.02, abs=8)

    # transitions sit on the grid of the offset bit period
    edges = np.flatnonzero(np.diff(case.bits)) + 1
    edge_times = case.bit0_time + edges * case.samples_per_bit
    middle = edge_times[(edge_times > 10) & (edge_times < case.clean.size - 10)]
    index = np.round(middle).astype(int)
    assert np.max(np.abs(case.clean[index])) < 0.5 * params.amplitude


def test_dropout_depth():
    params = channel.ChannelParams(bits=20000, seed=6, snr_db=None, defects=[
        {"type": "dropout", "start": 8000, "length": 2000, "depth": 0.1, "onset": 32}])
    case = channel.synthesize(params)
    inside = case.clean[int(case.bit_time(8400)):int(case.bit_time(9600))]
    outside = case.clean[int(case.bit_time(2000)):int(case.bit_time(6000))]
    assert np.max(np.abs(inside)) == pytest.approx(0.1 * np.max(np.abs(outside)), rel=0.05)



def test_uniform_run_lengths():
    params = channel.ChannelParams(bits=60000, seed=12, snr_db=None, run_distribution="uniform")
    runs = internal_runs(channel.synthesize(params).bits)
    counts = np.bincount(runs[runs <= params.max_run], minlength=params.max_run + 1)[params.min_run:params.max_run + 1]
    assert counts.min() > 0.8 * counts.mean()
    assert counts.max() < 1.2 * counts.mean()

    # the default draws short runs far more often
    default = internal_runs(channel.synthesize(channel.ChannelParams(bits=60000, seed=12,
                                                                     snr_db=None)).bits)
    assert np.mean(default == params.min_run) > 2.0 * np.mean(runs == params.min_run)


def test_unknown_run_distribution():
    with pytest.raises(ValueError):
        channel.synthesize(channel.ChannelParams(bits=2000, run_distribution="flat"))


def test_dropout_to_silence_keeps_the_noise():
    params = channel.ChannelParams(bits=20000, seed=6, snr_db=26.0, defects=[
        {"type": "dropout", "start": 8000, "length": 2000, "depth": 0.0, "onset": 16}])
    case = channel.synthesize(params)
    inside = slice(int(case.bit_time(8100)), int(case.bit_time(9900)))
    assert np.all(case.clean[inside] == 0.0)
    assert np.std(case.samples[inside]) == pytest.approx(case.noise_sigma, rel=0.05)

def test_seeded_and_files(tmp_path):
    params = channel.ChannelParams(bits=3000, seed=9, jitter_rms=0.03, freq_offset=-0.01)
    first = channel.synthesize(params)
    second = channel.synthesize(params)
    assert np.array_equal(first.samples, second.samples)
    channel.write_case(first, tmp_path / "case")
    wave = np.loadtxt(tmp_path / "case.wave")
    assert wave.shape == (first.samples.size // 2, 2)
    assert np.allclose(wave.ravel(), first.samples, atol=1e-4)
    bits = np.loadtxt(tmp_path / "case.bits", dtype=int)
    assert np.array_equal(bits, first.bits)
