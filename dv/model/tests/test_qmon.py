from bittrue import qmon
from bittrue.qmon import Qmon, Taps


def run(model, cycles, taps=None, controls=None):
    """taps: {cycle: Taps of beam 0}; controls: {cycle: dict of step arguments}."""
    outputs = []
    for t in range(cycles):
        arguments = dict((controls or {}).get(t, {}))
        arguments.setdefault("window_shift", 2)
        outputs.append(model.step(taps=[(taps or {}).get(t, Taps())], **arguments))
    return outputs


def crossing(error):
    return Taps(phase_valid=1, phase_error=error & 0xFFF)


def test_square_from_halves():
    for error in (0, 1, -1, 63, 64, -64, 2047, -2048, 1000, -777):
        assert qmon.square(error & 0xFFF) == error * error


def test_restoring_root():
    assert qmon.restoring_sqrt(0) == 0
    assert qmon.restoring_sqrt(15) == 3
    assert qmon.restoring_sqrt(16) == 4
    assert qmon.restoring_sqrt((1 << 40) - 1) == (1 << 20) - 1


def test_jitter_of_a_four_crossing_window():
    # errors of +-100 LSB: S = 40,000, Q = 40,000 * 2^14 = 25,600^2, J = (640,000 + 256) >> 9
    assert qmon.jitter_percent(40000, 2) == 1250

    # crossing of cycle 1 is before the start, the one of the start cycle 2 counts
    taps = {1: crossing(500), 2: crossing(100), 3: crossing(-100), 5: crossing(100),
            7: crossing(-100), 8: crossing(700)}
    out = run(Qmon(), 60, taps, {2: {"start": 1}})

    # fourth crossing is registered in 7 and processed in 8, so done rises in 8 + 26
    assert [out[t].busy for t in (2, 3, 33)] == [0, 1, 1]
    assert [t for t in range(60) if out[t].done] == list(range(34, 60))
    assert all(out[t].busy == 0 for t in range(34, 60))
    assert out[33].jitter == 0 and out[34].jitter == 1250
    assert out[59].invalid == 0


def test_window_that_never_fills_stays_busy():
    out = run(Qmon(), 100, {3: crossing(10)}, {1: {"start": 1}})
    assert all(out[t].busy and not out[t].done for t in range(2, 100))


def test_histogram_bins_and_update_delay():
    samples = {3: -128, 4: 127, 5: 0, 6: -1, 7: -125, 8: -124}
    taps = {t: Taps(eq_valid=1, eq_sample=value & 255) for t, value in samples.items()}
    taps[9] = Taps(eq_valid=0, eq_sample=0)
    model = Qmon()
    out = run(model, 20, taps, {1: {"start": 1}})

    # tap of cycle 3 is processed in 4 and shows in hist_count_o from 6
    assert out[5].histogram[0] == 0 and out[6].histogram[0] == 1
    final = out[19].histogram
    assert final[0] == 2 and final[1] == 1 and final[63] == 1
    assert final[32] == 1 and final[31] == 1 and sum(final) == 6


def test_start_clears_histogram_in_flight():
    taps = {t: Taps(eq_valid=1, eq_sample=40) for t in range(2, 12)}
    out = run(Qmon(), 16, taps, {1: {"start": 1}, 9: {"start": 1}})

    # taps of 2 to 6 show by cycle 9, those of 7 and 8 are dropped by the restart in 9,
    # and those of 9 to 11 count in the new window
    bin_40 = (40 + 128) >> 2
    assert out[9].histogram[bin_40] == 5
    assert out[10].histogram[bin_40] == 0
    assert out[15].histogram[bin_40] == 3


def test_defect_marks_the_window_invalid_until_the_end_cycle():
    taps = {2: crossing(0), 3: crossing(0), 4: crossing(0), 5: crossing(0),
            6: Taps(defect=1)}
    out = run(Qmon(), 40, taps, {1: {"start": 1}})
    assert out[32].done == 1 and out[32].invalid == 0

    taps[4] = Taps(phase_valid=1, eq_valid=1, eq_defect=1)
    out = run(Qmon(), 40, taps, {1: {"start": 1}})
    assert out[5].invalid == 0 and out[6].invalid == 1 and out[32].invalid == 1


def test_select_change_starts_and_picks_the_beam():
    model = Qmon(num_beams=2)
    outputs = []
    for t in range(40):
        beam1 = crossing(64) if 4 <= t < 8 else Taps()
        outputs.append(model.step(select=1 if t >= 3 else 0, window_shift=2,
                                  taps=[crossing(-2048), beam1]))
    assert outputs[3].busy == 0 and outputs[4].busy == 1
    assert outputs[33].done == 0 and outputs[34].done == 1
    assert outputs[34].jitter == (25 * 64 * 256 + 256) >> 9


def beat(bits, erasures=0, frame_start=0):
    data = sum(bit << i for i, bit in enumerate(bits)) | (erasures << 112)
    return Taps(beat_valid=1, beat_data=data, beat_user=frame_start)


def test_pattern_errors_and_events():
    # L = 4 and r = 2: positions 4 to 15 of the first frame beat expect p[0..5], all zero
    first = [1, 1, 1, 1] + [0] * 12
    first[5] = 1
    first[9] = 1
    first[12] = 1

    # next beat expects p[6..13] = 1 0 0 0 0 0 1 1, each twice; position 15 is wrong
    second = [1, 1] + [0] * 10 + [1, 1, 1, 0]
    taps = {2: beat([1] * 16), 10: beat(first, erasures=1 << 12, frame_start=1),
            20: beat(second)}
    controls = {1: {"start": 1}}
    for t in range(2, 40):
        controls[t] = {"pattern_en": 1, "sync_len": 4, "min_run3": 0}
    out = run(Qmon(), 40, taps, controls)

    # the beat of cycle 2 comes before any frame start and is ignored
    # positions 14 and 15 of the frame beat are checked in 19 and counted from 20
    assert (out[19].bits, out[19].bit_errors, out[19].error_events) == (9, 2, 1)
    assert (out[20].bits, out[20].bit_errors, out[20].error_events) == (11, 2, 1)

    # positions 14 and 15 of the beat of cycle 20 are checked in 29 and counted from 30
    assert (out[29].bits, out[29].bit_errors, out[29].error_events) == (25, 2, 1)
    assert (out[30].bits, out[30].bit_errors, out[30].error_events) == (27, 3, 2)

    # the frame beat is processed in 11, positions 4 and 5 are checked in 14
    assert out[14].bits == 0
    assert out[15].bits == 2 and out[15].bit_errors == 1 and out[15].error_events == 1


def test_pattern_sequence():
    state = qmon.PRBS_SEED
    bits = ""
    for _ in range(28):
        bits += str(state & 1)
        state = qmon.prbs_step(state)
    assert bits == "0000001000001100001010001111"
