import numpy as np
import pytest

import channel


def plain(**fields):
    values = dict(bits=8000, seed=5, snr_db=None, phase=0.3, first_sync=600)
    values.update(fields)
    return channel.ChannelParams(**values)


def crossing_times(clean, centre=0.0):
    """Sample times at which the noiseless waveform crosses its centre, by linear
    interpolation between samples."""
    above = clean > centre
    index = np.flatnonzero(above[1:] != above[:-1])
    left = clean[index] - centre
    right = clean[index + 1] - centre
    return index + left / (left - right)


def matched_crossings(case, first_bit, last_bit):
    """Measured crossing and the transmission time of its bit, for transitions with runs of at
    least four bits on both sides, where the symmetric pulse puts the crossing on the edge."""
    bits = case.bits
    edges = np.flatnonzero(np.diff(bits)) + 1
    runs = np.diff(np.concatenate(([0], edges, [bits.size])))
    measured = crossing_times(case.clean)
    pairs = []
    for n, edge in enumerate(edges):
        if not first_bit <= edge < last_bit or runs[n] < 4 or runs[n + 1] < 4:
            continue
        expected = float(case.bit_time(edge))
        nearest = measured[np.argmin(np.abs(measured - expected))]
        pairs.append((edge, expected, nearest))
    return np.array(pairs)


def test_no_event_leaves_the_waveform_unchanged():
    base = channel.synthesize(plain(snr_db=26.0))
    again = channel.synthesize(plain(snr_db=26.0, phase_jumps=[], rate_steps=[]))
    assert np.array_equal(base.samples, again.samples)
    assert base.times is None and base.events == []


@pytest.mark.parametrize("osr, fraction", [(4, 0.5), (4, -0.25), (8, 0.5)])
def test_phase_jump_delays_every_later_bit(osr, fraction):
    jump_bit = 4000
    base = channel.synthesize(plain(osr=osr))
    jumped = channel.synthesize(plain(osr=osr, phase_jumps=[{"bit": jump_bit, "fraction": fraction}]))
    shift = fraction * osr
    assert shift == int(shift)
    shift = int(shift)

    # before the jump, outside the pulse's reach, the waveform is the same
    jump_time = base.bit0_time + jump_bit * osr
    reach = int(6 * osr)
    before = int(jump_time) - reach
    np.testing.assert_allclose(jumped.clean[:before], base.clean[:before], atol=1e-9)

    # after it, the same waveform arrives shift samples later
    after = int(jump_time) + reach + abs(shift)
    end = min(base.clean.size, jumped.clean.size) - abs(shift) - 1
    np.testing.assert_allclose(jumped.clean[after:end], base.clean[after - shift:end - shift],
                               atol=1e-9)
    assert jumped.events[0]["kind"] == "jump"
    assert jumped.events[0]["bit"] == jump_bit


def test_phase_jump_moves_the_measured_crossings():
    jump_bit = 4000
    case = channel.synthesize(plain(phase_jumps=[{"bit": jump_bit, "fraction": 0.5}]))
    early = matched_crossings(case, 1000, jump_bit - 20)
    late = matched_crossings(case, jump_bit + 20, 7900)
    grid = lambda rows: rows[:, 2] - (case.bit0_time + rows[:, 0] * 4.0)
    assert abs(np.median(grid(early))) < 0.05
    assert abs(np.median(grid(late)) - 2.0) < 0.05


@pytest.mark.parametrize("start, offset", [(0.0, 0.015), (0.005, -0.012), (-0.01, 0.02)])
def test_rate_step_changes_the_crossing_period(start, offset):
    step_bit = 3500
    case = channel.synthesize(plain(freq_offset=start,
                                    rate_steps=[{"bit": step_bit, "offset": offset}]))

    # a line fitted to the measured crossings against their bit index gives the bit period
    for first, last, rate in ((800, step_bit, start), (step_bit, 7900, offset)):
        rows = matched_crossings(case, first, last)
        assert rows.shape[0] > 50
        period = np.polyfit(rows[:, 0], rows[:, 2], 1)[0]
        assert period == pytest.approx(4.0 / (1.0 + rate), abs=2e-4)
        assert np.max(np.abs(rows[:, 2] - rows[:, 1])) < 0.3

    # the bit period is continuous at the step, so the edge time has no jump there
    assert float(case.bit_time(step_bit)) == pytest.approx(
        case.bit0_time + step_bit * 4.0 / (1.0 + start), abs=1e-6)
    assert case.events[0]["samples_per_bit"] == pytest.approx(4.0 / (1.0 + offset))


def test_sync_and_defect_lines_follow_the_events(tmp_path):
    params = plain(rate_steps=[{"bit": 3000, "offset": 0.02}],
                   phase_jumps=[{"bit": 5000, "fraction": 0.5}],
                   defects=[{"type": "dropout", "start": 6000, "length": 300, "depth": 0.1}])
    case = channel.synthesize(params)
    channel.write_case(case, tmp_path / "case")
    period = 4.0 / 1.02
    for line in (tmp_path / "case.sync").read_text().splitlines():
        _, start, _, cycle = (int(value) for value in line.split())
        time = case.bit0_time + min(start, 3000) * 4.0 + max(start - 3000, 0) * period
        if start >= 5000:
            time += 0.5 * period
        assert cycle == int(np.floor(time / 2))
    kind, start, end, first, last, _ = (tmp_path / "case.defects").read_text().split()
    assert int(first) == int(np.floor(float(case.bit_time(6000)) / 2))
    assert int(last) == int(np.floor(float(case.bit_time(6300)) / 2))

    rows = [line.split() for line in (tmp_path / "case.events").read_text().splitlines()]
    assert [row[0] for row in rows] == ["step", "jump"]
    assert int(rows[0][1]) == 3000 and int(rows[1][1]) == 5000
    assert int(rows[1][2]) == int(np.floor(float(case.bit_time(5000)) / 2))
    assert float(rows[1][4]) == pytest.approx(period)

    # the waveform ends with the last bit
    assert case.samples.size // 2 == int(np.floor(float(case.bit_time(case.bits.size)) / 2)) - 1


def head(**fields):
    values = dict(bits=8000, seed=9, snr_db=None, tracks=4, xtalk_db=-16.0, xtalk_width=1.3,
                  xtalk_sign=-1.0, track_rates=[0.001, -0.001, 0.0005, 0.0, -0.0008, 0.001],
                  xtalk_skew=[[-2.0, 3.0], [-3.25, 5.5], [4.0, -6.75], [7.5, -1.0]])
    values.update(fields)
    return channel.ChannelParams(**values)


def test_event_of_one_track_reaches_its_neighbours_only_through_crosstalk():
    jump = [{"bit": 4000, "fraction": 0.5, "track": 1}]
    base = channel.synthesize_tracks(head())
    jumped = channel.synthesize_tracks(head(phase_jumps=jump))

    # track 1 alone carries the jump
    own = [channel.synthesize(channel.track_params(head(phase_jumps=jump), track))
           for track in range(4)]
    assert own[1].events and not own[0].events and not own[2].events and not own[3].events
    for track in (0, 2, 3):
        size = min(own[track].clean.size, base[track].clean.size)
        np.testing.assert_allclose(
            jumped[track].clean[:size] - sum(jumped[track].crosstalk.values())[:size],
            base[track].clean[:size] - sum(base[track].crosstalk.values())[:size], atol=1e-9)

    # the neighbours of track 1 see it change after the jump, beam 3 does not see it at all
    size = min(base[0].clean.size, jumped[0].clean.size)
    assert not np.allclose(jumped[0].crosstalk[1][:size], base[0].crosstalk[1][:size])
    assert not np.allclose(jumped[2].crosstalk[1][:size], base[2].crosstalk[1][:size])
    assert np.array_equal(jumped[3].clean, base[3].clean)


def test_rate_step_of_the_head_keeps_each_track_difference():
    params = head(rate_steps=[{"bit": 3000, "offset": 0.015}])
    for track in range(-1, 5):
        single = channel.track_params(params, track)
        assert single.rate_steps == [{"bit": 3000,
                                      "offset": pytest.approx(0.015 + params.track_rates[track + 1])}]
    cases = channel.synthesize_tracks(params)
    for beam, case in enumerate(cases):
        assert case.events[0]["samples_per_bit"] == pytest.approx(
            4.0 / (1.0 + 0.015 + params.track_rates[beam + 1]))


@pytest.mark.parametrize("fields", [
    {"phase_jumps": [{"bit": 100, "fraction": 1.0}]},
    {"phase_jumps": [{"bit": 9000, "fraction": 0.5}]},
    {"rate_steps": [{"bit": 0, "offset": 0.01}]},
    {"rate_steps": [{"bit": 100, "offset": -0.6}]},
])
def test_bad_events_are_refused(fields):
    with pytest.raises(ValueError):
        channel.synthesize(plain(**fields))


def test_dropout_of_one_track_reaches_its_neighbours_only_through_crosstalk():
    dropout = [{"type": "dropout", "start": 4000, "length": 1500, "depth": 0.1, "track": 2}]
    base = channel.synthesize_tracks(head())
    dropped = channel.synthesize_tracks(head(defects=dropout))
    assert [len(case.defects) for case in dropped] == [0, 0, 1, 0]
    assert "track" not in dropped[2].defects[0]

    # only the leak of track 2 changes on beams 1 and 3, and beam 0 is untouched
    np.testing.assert_array_equal(dropped[0].samples, base[0].samples)
    for beam in (1, 3):
        np.testing.assert_allclose(dropped[beam].samples - dropped[beam].crosstalk[2],
                                   base[beam].samples - base[beam].crosstalk[2], atol=1e-9)
        assert not np.allclose(dropped[beam].crosstalk[2], base[beam].crosstalk[2])
    assert np.std(dropped[2].clean) < np.std(base[2].clean)


def test_dropout_without_a_track_covers_every_track():
    dropout = [{"type": "dropout", "start": 4000, "length": 1500, "depth": 0.1}]
    assert [len(case.defects) for case in channel.synthesize_tracks(head(defects=dropout))] == [
        1, 1, 1, 1]
