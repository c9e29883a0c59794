import math

import pytest

from bittrue import fe_ctrl
from bittrue.fe_ctrl import FeCfg, FeCtrl


def square(t, amplitude, period=6):
    value = amplitude if (t // (period // 2)) % 2 else -amplitude
    return (value, value)


def test_db_table():
    assert fe_ctrl.DB[0] == 0 and fe_ctrl.DB[1] == 0
    assert fe_ctrl.DB[255] == 474
    assert fe_ctrl.DB[96] == math.floor(20 * math.log10(96) * 256 / 26 + 0.5) == 390
    assert fe_ctrl.DB[2] == 59


def test_tracker_attack_steps():
    model = FeCtrl()
    for _ in range(4):
        model.step((40, -40), cfg=FeCfg(gain_en=0, offset_en=0))

    # hi_q is 40 from cycle 1; with attack shift 2 the peak takes 2560, 4480, 5920
    assert model.peak == 5920 and model.bottom == -5920


def test_disabled_loop_follows_init_codes():
    model = FeCtrl()
    cfg = FeCfg(gain_en=0, offset_en=0)
    out = [model.step((0, 0), cfg=cfg, gain_init=77, offset_init=-5) for _ in range(3)]
    assert (out[0].gain_code, out[0].offset_code) == (128, 0)
    assert (out[1].gain_code, out[1].offset_code) == (77, -5)


def test_gain_step_on_first_tick():
    model = FeCtrl()
    cfg = FeCfg(offset_en=0, defect_mask=0)
    codes = [model.step((0, 0), cfg=cfg).gain_code for _ in range(120)]

    # silent input: env_db = 0, gain_err = DB[96] = 390 from cycle 3, step = 390 << 8 >> 2;
    # warm_q rises after cycle 64, so the first tick is cycle 79 (low 4 bits all 1) and the
    # code moves from cycle 80
    assert set(codes[:80]) == {128}
    assert codes[80] == (128 * 256 + (390 << 6)) >> 8 == 225
    assert codes[95] == codes[80]
    assert codes[96] == 255


def test_silence_after_reset_holds_the_codes():
    model = FeCtrl()
    out = [model.step((0, 0)) for _ in range(3000)]

    # short_level_q = LOG(0) + 53 - 128 = -75 is below the no-signal level 128, so the dropout
    # flag and defect_o rise at the edge closing cycle 65, once warm_q is 1 and before the
    # first tick, and they stay up well past the off-track hold budget of 32 x 16 cycles
    defect = [o.defect for o in out]
    assert defect.index(1) == 66 and all(defect[66:])
    assert all(o.dropout for o in out[66:])
    assert {(o.gain_code, o.offset_code) for o in out} == {(128, 0)}


def test_signal_after_silence_warms_up_again():
    cfg = FeCfg(gain_en=0, offset_en=0)
    model = FeCtrl()
    arrival = 1000
    out = []
    cycles = []
    for t in range(arrival + 2000):
        amplitude = 48 if t >= arrival else 0
        out.append(model.step(square(t, amplitude), cfg=cfg))
        cycles.append(model.cycle)

    # the short level passes 160 a few cycles after the signal arrives; that cycle clears the
    # flags and restarts the cycle counter, and warm-up then takes another 64 cycles
    restart = [t for t in range(arrival, len(cycles)) if cycles[t] == 0][0]
    assert arrival < restart < arrival + 16
    assert all(o.defect for o in out[66:restart + 1])
    assert not any(o.defect for o in out[restart + 1:])
    assert model.warm and model.signal
    assert abs((model.track_avg >> 12) - model.short_level) < 60


def restart_delay(mode, snr_db, seed):
    import numpy as np

    import channel

    case = channel.synthesize(channel.ChannelParams(bits=600, seed=seed, snr_db=snr_db,
                                                    osr=4 << mode))
    silence = 2000 << mode
    model = FeCtrl()
    gain, offset = 128, 0
    pairs = case.samples.reshape(-1, 2)
    for t in range(silence + len(pairs)):
        pair = pairs[t - silence] if t >= silence else (0.0, 0.0)
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        adc = [int(np.clip(np.round(v * scale + 0.5 * offset), -128, 127)) for v in pair]
        out = model.step(adc, mode=mode)
        gain, offset = out.gain_code, out.offset_code
        if t >= silence and model.cycle == 0:
            return t - silence
    return None


@pytest.mark.parametrize("mode", [0, 1])
def test_signal_after_silence_restarts_within_32_cycles(mode):
    for snr_db, seed in ((20, 51), (26, 52), (32, 53)):
        delay = restart_delay(mode, snr_db, seed)
        assert delay is not None and delay < 32


def test_no_restart_after_a_total_loss():
    cfg = FeCfg(gain_en=0, offset_en=0)
    model = FeCtrl()
    out = []
    for t in range(3000):
        amplitude = 0 if 1000 <= t < 1500 else 48
        out.append(model.step(square(t, amplitude), cfg=cfg))
        assert model.cycle == t + 1

    # a beam that has had a signal keeps its smoothed level through a loss to silence
    assert not any(o.defect for o in out[:1000])
    assert all(o.dropout for o in out[1040:1500])
    assert not any(o.defect for o in out[1600:])


def test_dropout_reaches_defect_after_the_pipeline():
    cfg = FeCfg(gain_en=0, offset_en=0, defect_mask=1)
    model = FeCtrl()
    start = 800
    defect = []
    for t in range(1000):
        amplitude = 48 if t < start else 0
        defect.append(model.step(square(t, amplitude), cfg=cfg).defect)
    assert not any(defect[:start])

    # adc_i to short_q 5 cycles and to defect_o 9, then the short filter falls by the depth
    first = defect.index(1)
    assert start + 9 <= first <= start + 32
    assert all(defect[first:])


def dropout_delay(mode, snr_db, seed):
    import channel

    start = 3000
    params = channel.ChannelParams(bits=4500, seed=seed, snr_db=snr_db, osr=4 << mode, defects=[
        {"type": "dropout", "start": start, "length": 1000, "depth": 0.1, "onset": 1}])
    case, outs = closed_loop(params, mode=mode)
    full_depth = case.bit_cycle(start + 1)
    assert not any(o.defect for o in outs[case.bit_cycle(1000):full_depth - 40])
    return [t for t in range(full_depth - 40, len(outs)) if outs[t].defect][0] - full_depth


@pytest.mark.parametrize("mode", [0, 1])
def test_dropout_to_10_percent_within_16_bits(mode):
    for snr_db, seed in ((20, 41), (26, 42), (32, 43)):
        assert dropout_delay(mode, snr_db, seed) <= 32 << mode


def deep_runs_before_rise(mode, dip_cycles):
    """Square wave at amplitude 48 with dips to 12 of dip_cycles cycles every 400 cycles, loops
    off. Returns, for every rise of the dropout flag, the deep cycles in a row before it, and
    the longest deep run seen."""
    cfg = FeCfg(gain_en=0, offset_en=0, defect_mask=1)
    model = FeCtrl()
    run = longest = 0
    rises = []
    for t in range(3000 << mode):
        dip = t >= 800 << mode and t % 400 < dip_cycles
        before = model.dropout
        deep = model.drop_rel < -2 * cfg.dropout_thr
        model.step(square(t, 12 if dip else 48), cfg=cfg, mode=mode)
        if model.dropout and not before and not model.quiet:
            rises.append(run + 1)
        run = run + 1 if deep else 0
        longest = max(longest, run)
    return rises, longest


@pytest.mark.parametrize("mode", [0, 1])
def test_dropout_waits_two_bits_below_the_depth(mode):
    confirm = 2 << (1 + mode)
    for dip_cycles in range(4, 40, 2):
        rises, longest = deep_runs_before_rise(mode, dip_cycles)
        assert all(run >= confirm for run in rises)
        if 0 < longest < confirm:
            assert rises == []
    # some dip is deep for fewer cycles than the wait, and a long one sets the flag
    assert any(0 < deep_runs_before_rise(mode, d)[1] < confirm for d in range(4, 40, 2))
    assert deep_runs_before_rise(mode, 60 << mode)[0]


def test_short_level_pairs_each_measure_with_the_reference_of_its_cycle():
    cfg = FeCfg(gain_en=0, offset_en=0, defect_mask=0)
    model = FeCtrl()
    history = []
    for t in range(400):
        gain_init = 128 if t < 203 else 100
        amplitude = 40 if t < 250 else 12
        model.step(square(t, amplitude), cfg=cfg, gain_init=gain_init)
        picked = model.short_avg if model.pick else model.short
        history.append((picked, model.gain_ref, model.short_level))

    # short_log_q one edge after the picked short measure, short_level_q one edge later with
    # gain_ref_q
    for t in range(100, len(history) - 2):
        short, _, _ = history[t]
        _, reference, _ = history[t + 1]
        assert history[t + 2][2] == fe_ctrl.log_level(short >> 4) + 53 - reference
    assert {reference for _, reference, _ in history[210:]} == {100}


def test_log_table_octaves():
    assert fe_ctrl.log_level(255) == fe_ctrl.DB[255]
    assert fe_ctrl.log_level(256) == fe_ctrl.DB[128] + 59
    assert fe_ctrl.log_level(1500) == fe_ctrl.DB[187] + 177


def test_restore_on_defect_start():
    cfg = FeCfg(offset_en=0, defect_mask=1)
    model = FeCtrl()
    gains = []
    defects = []
    gain = 128
    for t in range(900):
        # a VGA in front closes the loop
        amplitude = 24 * 10 ** ((gain - 128) * 26 / 256 / 20) if t < 700 else 0
        out = model.step(square(t, round(amplitude)), cfg=cfg)
        gain = out.gain_code
        gains.append(out.gain_code)
        defects.append(out.defect)
    first = defects.index(1)
    assert 700 < first <= 700 + 21
    assert abs(gains[650] - (128 + fe_ctrl.DB[96] - fe_ctrl.DB[48])) <= 4

    # the restored code is the one the new snapshot took one S = 64 period before;
    # the snapshot tick of the cycle that raises the flag is not taken
    snapshot_cycles = [t for t in range(first - 1) if t % 64 == 63]
    expected = gains[snapshot_cycles[-2]]
    assert gains[first] == expected
    assert len(set(gains[first:])) == 1


def false_defect_cycles(cfg, **channel_fields):
    import numpy as np

    import channel

    case = channel.synthesize(channel.ChannelParams(bits=6000, seed=31, **channel_fields))
    model = FeCtrl()
    gain, offset = 128, 0
    count = 0
    for t, pair in enumerate(case.samples.reshape(-1, 2)):
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        adc = [int(np.clip(np.round(v * scale + 0.5 * offset), -128, 127)) for v in pair]
        out = model.step(adc, cfg=cfg)
        gain, offset = out.gain_code, out.offset_code
        count += t > 2000 and out.defect
    return count


SHORT_RUNS = {"max_run": 5, "sync_pattern": "111110000011111000001111100000"}


def test_no_dropout_on_clean_channel_with_short_runs():
    assert false_defect_cycles(FeCfg(defect_mask=1), snr_db=26, **SHORT_RUNS) == 0


def test_no_dropout_on_clean_channel_with_long_runs():
    # runs of up to 9 bits in the data and 12 in the mark
    assert false_defect_cycles(FeCfg(defect_mask=1), snr_db=26, max_run=9) == 0


def test_no_defect_on_clean_channel_with_register_defaults():
    assert false_defect_cycles(FeCfg(), snr_db=26, **SHORT_RUNS) == 0


def closed_loop(params, mode=0, cfg=None):
    import numpy as np

    import channel

    case = channel.synthesize(params)
    model = FeCtrl()
    gain, offset = 128, 0
    outs = []
    for pair in case.samples.reshape(-1, 2):
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        adc = [int(np.clip(np.round(v * scale + 0.5 * offset), -128, 127)) for v in pair]
        out = model.step(adc, cfg=cfg, mode=mode)
        gain, offset = out.gain_code, out.offset_code
        outs.append(out)
    return case, outs


def test_no_repeated_holds_after_a_6db_level_drop():
    import channel

    params = channel.ChannelParams(bits=9000, seed=3, snr_db=26, defects=[
        {"type": "drift", "start": 3000, "length": 200, "gain_db": -6.0, "centre": 0.0}])
    case, outs = closed_loop(params)
    defect = [o.defect for o in outs]

    # a track 6 dB weaker is not an off-track condition, so once the loop has followed the
    # change no defect remains
    settled = case.bit_cycle(3200) + 4000
    assert sum(defect[settled:]) == 0


def test_track_level_average_steps():
    model = FeCtrl()
    model.warm = 1
    model.short_level = 300
    model.track_avg = 390 << 12
    model.track_diff = 0
    model.step((0, 0), cfg=FeCfg(defect_mask=0))

    # the difference is registered first, so the average moves one cycle later:
    # diff = (300 - 390) << 12 = -368640, then avg = 1597440 + (-368640 >> 9) = 1596720
    assert model.track_avg == 390 << 12 and model.track_diff == -368640
    model.short_level = 300
    model.step((0, 0), cfg=FeCfg(defect_mask=0))
    assert model.track_avg == 1596720


def test_track_level_reaches_set_level_after_a_step():
    model = FeCtrl()
    cfg = FeCfg(defect_mask=0)
    model.warm = 1
    model.track_avg = 389 << 12
    model.short_level = 389
    count = 0
    while (model.track_avg >> 12) >= 320:
        model.short_level = 300
        model.step((0, 0), cfg=cfg)
        count += 1

    # the average closes the distance to 300 with a time constant of 512 cycles and a
    # one-cycle late difference, so it crosses 320 after about 1 + 512 x ln(89 / 20) = 765
    # cycles; flooring the negative steps makes it a few cycles sooner
    assert 765 - 8 <= count <= 765


def fade_to_40_percent(mode):
    import channel

    return channel.ChannelParams(bits=10000, seed=3, snr_db=26, osr=4 << mode, defects=[
        {"type": "fade", "start": 2000, "length": 6000, "depth": 0.4, "onset": 2000}])


def check_fade_flags_offtrack(mode):
    case, outs = closed_loop(fade_to_40_percent(mode), mode=mode)
    start, plateau, end = case.bit_cycle(2000), case.bit_cycle(4000), case.bit_cycle(8000)
    spans = [t for t in range(1, len(outs)) if outs[t].defect and not outs[t - 1].defect]
    assert not any(o.defect for o in outs[:start])
    assert spans and start < spans[0] < plateau + 2000
    assert outs[spans[0]].offtrack and not outs[spans[0]].dropout

    # every off-track hold is counted, so the beam leaves the hold once within
    # drift_hold_limit x P cycles (P = 16 << mode) plus the restore, and reports it
    held = sum(o.defect for o in outs[start:end])
    assert held <= 32 * (16 << mode) + (16 << mode)
    assert sum(o.drift_disable for o in outs[start:end]) == 1
    assert not any(o.defect for o in outs[end + (2000 << mode):])


def test_slow_fade_to_40_percent_flags_offtrack():
    check_fade_flags_offtrack(0)


def test_slow_fade_to_40_percent_flags_offtrack_at_8x():
    check_fade_flags_offtrack(1)


def test_offtrack_holds_are_bounded_at_the_threshold():
    import channel

    # at SNR 30 dB a track 6 dB weaker reads close to the set level 320, so the smoothed
    # level may cross it, and the hold budget must then end the hold
    params = channel.ChannelParams(bits=9000, seed=3, snr_db=30, defects=[
        {"type": "drift", "start": 3000, "length": 200, "gain_db": -6.0, "centre": 0.0}])
    case, outs = closed_loop(params)
    after = case.bit_cycle(3000)
    held = sum(o.defect for o in outs[after:])
    assert held <= 32 * 16 + 16
    assert sum(o.defect_start for o in outs[after:]) <= 1


def test_gain_drift_is_net_of_the_smoothed_level():
    model = FeCtrl()
    model.warm = 1
    model.gain.acc = 150 << 8
    model.offset.acc = -1024
    model.track_avg = 300 << 12
    out = model.step((0, 0), cfg=FeCfg(defect_mask=0))

    # disarmed, the average takes the drift quantity of the cycle and the flags stay clear
    assert model.gain.avg == (150 << 8) + (300 << 8) and model.offset.avg == -1024
    assert model.drift == 0 and out.offtrack == 0

    # a level 10 steps lower with a gain code 10 steps higher is no drift
    model.arm = 1
    model.gain.acc = 160 << 8
    model.track_avg = 290 << 12
    model.step((0, 0), cfg=FeCfg(defect_mask=0))
    model.step((0, 0), cfg=FeCfg(defect_mask=0))
    assert model.gain.dev == 0


def quiet_trace(cfg, amplitude, cycles=1500, silence=0):
    model = FeCtrl()
    levels, quiet, out = [], [], []
    for t in range(cycles):
        value = amplitude if t >= silence else 0
        out.append(model.step(square(t, value), cfg=cfg))
        levels.append(model.short_level)
        quiet.append(model.quiet)
    return model, levels, quiet, out


def test_no_signal_set_level_comes_from_its_field():
    # a square wave of 16 LSB at the reset codes settles to short levels of 299 to 310
    base = dict(gain_en=0, offset_en=0, defect_mask=1, quiet_clear=200)
    model, levels, quiet, out = quiet_trace(FeCfg(**base, quiet_set=149), 16)
    assert min(levels[1000:]) == 299 and max(levels[1000:]) == 310
    assert not any(quiet) and model.signal
    assert not any(o.defect for o in out)

    # one step higher, the lowest level 299 is below 2 x 150, and the steady signal is held as
    # a dropout from then on because the clear level 400 is never reached
    model, levels, quiet, out = quiet_trace(FeCfg(**base, quiet_set=150), 16)
    first = quiet.index(1)
    assert first >= 65 and levels[first - 1] < 300
    assert all(quiet[first:])
    assert all(o.dropout and o.defect for o in out[first + 1:])


def test_no_signal_clear_level_decides_the_restart():
    # silence, then the 16 LSB square wave whose short level peaks at 310
    base = dict(gain_en=0, offset_en=0, defect_mask=1)
    model, levels, quiet, out = quiet_trace(FeCfg(**base, quiet_clear=155), 16, 3000, 1000)
    assert model.signal and not any(o.defect for o in out[1200:])
    model, levels, quiet, out = quiet_trace(FeCfg(**base, quiet_clear=156), 16, 3000, 1000)
    assert max(levels[1000:]) == 310
    assert not model.signal and all(quiet[66:])
    assert all(o.defect for o in out[67:])


def test_no_signal_hysteresis_between_the_two_levels():
    # after a signal, the level falls to about 189 (4 LSB), rises to about 224 (6 LSB) and then
    # to about 269 (10 LSB); only the last is above the clear level 2 x 120
    cfg = FeCfg(gain_en=0, offset_en=0, defect_mask=1, quiet_set=100, quiet_clear=120)
    model = FeCtrl()
    quiet = []
    for t in range(6000):
        amplitude = 48 if t < 1500 else 4 if t < 3000 else 6 if t < 4500 else 10
        model.step(square(t, amplitude), cfg=cfg)
        quiet.append(model.quiet)
    assert not any(quiet[:1500])
    assert all(quiet[2000:4500])
    assert not any(quiet[4600:])
    assert model.signal


def test_smaller_short_measure_is_picked_one_cycle_late():
    cfg = FeCfg(gain_en=0, offset_en=0, defect_mask=0)
    model = FeCtrl()
    picks = []
    for t in range(600):
        model.step(square(t, 30), cfg=cfg)
        picks.append((model.short, model.short_avg, model.pick))
    for t in range(len(picks) - 1):
        short, short_avg, _ = picks[t]
        assert picks[t + 1][2] == int(short_avg < short)


def test_slow_centre_follows_the_tracked_centre():
    model = FeCtrl()
    model.warm = 1
    model.sum = 40 << 8
    model.step((0, 0), cfg=FeCfg(defect_mask=0))

    # the difference is registered first: (40 << 8) - 0, then the average moves by it >> 8
    assert model.centre_diff == 40 << 8 and model.centre_avg == 0
    model.sum = 40 << 8
    model.step((0, 0), cfg=FeCfg(defect_mask=0))
    assert model.centre_avg == 40


def afe_loop(params, mode=0, latency=16, cutoff=8, scale=None):
    """Closes the loops through the testbench AFE: code latency, VGA, offset DAC and the
    one-pole anti-alias low-pass at the cutoff code's corner."""
    import channel

    case = channel.synthesize(params)
    weight = 1.0 - math.exp(-2.0 * math.pi * 75.0e6 * 2.0 ** (cutoff / 4.0) / 1.2e9)
    model = FeCtrl()
    gains = [128] * (latency + 1)
    offsets = [0] * (latency + 1)
    filtered = 0.0
    adc = (0, 0)
    outs = []
    for t, pair in enumerate(case.samples.reshape(-1, 2)):
        out = model.step(adc, mode=mode)
        outs.append(out)
        gains.append(out.gain_code)
        offsets.append(out.offset_code)
        gain = 10 ** ((gains[-latency - 1] - 128) * 26 / 256 / 20)
        level = 1.0 if scale is None else scale(t)
        values = []
        for value in pair:
            filtered += weight * (gain * value * level + 0.5 * offsets[-latency - 1] - filtered)
            rounded = filtered + 0.5 if filtered >= 0 else filtered - 0.5
            values.append(int(max(-128, min(127, math.trunc(rounded)))))
        adc = tuple(values)
    return case, outs


def dropout_in_mark(mode, snr_db, seed, offset, onset, depth, latency=16):
    import channel

    # the mark at bit 2,648 ends in runs of 12, after which the trackers' centre sits far off
    start = 600 + 2048 + offset
    length = 600
    params = channel.ChannelParams(bits=4000, seed=seed, snr_db=snr_db, osr=4 << mode,
                                   first_sync=600, defects=[
                                       {"type": "dropout", "start": start, "length": length,
                                        "depth": depth, "onset": onset}])
    case, outs = afe_loop(params, mode=mode, latency=latency)
    full_depth = int(case.bit_cycle(start + onset)) + latency + 1
    last = int(case.bit_cycle(start + length - onset)) + latency - 3
    return full_depth, last, outs


@pytest.mark.parametrize("mode, snr_db, seed, offset, onset, depth", [
    (0, 20, 4, 6, 16, 0.1),
    (0, 24, 4, 9, 16, 0.1),
    (1, 20, 1, 9, 16, 0.1),
    (1, 20, 1, 9, 1, 0.1),
    (1, 20, 1, 9, 1, 0.0),
])
def test_dropout_in_a_mark_is_held_from_the_detection_delay(mode, snr_db, seed, offset, onset,
                                                           depth):
    full_depth, last, outs = dropout_in_mark(mode, snr_db, seed, offset, onset, depth)
    low = [t - full_depth for t in range(full_depth + (32 << mode), last) if not outs[t].defect]
    assert low == []

    # one span, so the restore loads codes from before the dropout
    starts = [t for t in range(full_depth - 200, last) if outs[t].defect_start]
    assert len(starts) == 1


def holds_after_step(mode, snr_db, seed, gain_db, runs="maxentropic"):
    import channel

    step = 6000 if mode == 0 else 5000
    params = channel.ChannelParams(bits=step + 5000, seed=seed, snr_db=snr_db, osr=4 << mode,
                                   run_distribution=runs,
                                   defects=[{"type": "drift", "start": step, "length": 1,
                                             "gain_db": gain_db, "centre": 0.0}])
    case, outs = afe_loop(params, mode=mode)
    first = int(case.bit_cycle(step))
    bit_cycles = case.samples_per_bit / 2

    # holds that start within 100 bits of the end of the one before count as one
    holds = 0
    end = None
    last_start = 0
    for t in range(first, len(outs)):
        if outs[t].defect and not outs[t - 1].defect:
            if end is None or t - end > 100 * bit_cycles:
                holds += 1
            last_start = (t - first) / bit_cycles
        if not outs[t].defect and outs[t - 1].defect:
            end = t
    return holds, last_start


@pytest.mark.parametrize("mode, snr_db, seed, gain_db, runs", [
    (0, 20, 1, 6.0, "maxentropic"),
    (0, 32, 1, 6.0, "maxentropic"),
    (0, 20, 4, -6.0, "maxentropic"),
    (1, 20, 3, 6.0, "maxentropic"),
    (1, 32, 2, 6.0, "maxentropic"),
    # falls that held a second time while the smoothed level still lagged the new level
    (0, 20, 12, -6.0, "maxentropic"),
    (0, 20, 29, -6.0, "maxentropic"),
    (0, 20, 51, -6.0, "uniform"),
    (1, 20, 27, -6.0, "uniform"),
    (1, 20, 28, -6.0, "uniform"),
    # a fall whose weaker track dipped by the depth for one bit after the level had settled
    (0, 20, 54, -6.0, "maxentropic"),
])
def test_genuine_6db_step_causes_no_repeated_hold(mode, snr_db, seed, gain_db, runs):
    # the gain loop follows the step and both loops are locked again about 150 bits after it,
    # and no hold may start once they are
    holds, last_start = holds_after_step(mode, snr_db, seed, gain_db, runs)
    assert holds <= 1
    assert last_start < 150


def level_after_hold(mode, amplitude_after):
    """Square wave at amplitude 48 that falls to 12 for 160 cycles, which sets the dropout flag,
    and then continues at amplitude_after. Returns the registers of every cycle."""
    cfg = FeCfg(gain_en=0, offset_en=0, defect_mask=1)
    model = FeCtrl()
    fall = 3000 << mode
    cycles = []
    for t in range(fall + (1200 << mode)):
        amplitude = 48 if t < fall else 12 if t < fall + 160 else amplitude_after
        cycles.append((model.dropout, model.short_level, model.track_avg))
        model.step(square(t, amplitude), cfg=cfg, mode=mode)
    ends = [t for t in range(fall, len(cycles)) if cycles[t - 1][0] and not cycles[t][0]]
    return cycles, ends


@pytest.mark.parametrize("mode", [0, 1])
def test_level_that_stays_low_after_a_hold_replaces_the_smoothed_level(mode):
    # amplitude 26 reads about 53 steps below 48, above the clear level of the dropout flag
    cycles, ends = level_after_hold(mode, 26)
    assert len(ends) == 1
    end = ends[0]
    window = 128 << mode
    level_sum = sum(cycles[t][1] for t in range(end + 1, end + 1 + window))
    mean = level_sum // window
    before = cycles[end][2] >> 12
    assert mean + 20 < before

    # the window closes in cycle end + window, the test follows in the next two cycles, and the
    # load is seen one cycle later
    load = end + window + 3
    assert cycles[load][2] == (mean + 12) << 12
    for t in range(end + 1, load):
        assert cycles[t][2] != (mean + 12) << 12
        assert (cycles[t][2] >> 12) > mean + 12


@pytest.mark.parametrize("mode", [0, 1])
def test_level_that_returns_after_a_hold_keeps_the_smoothed_level(mode):
    cycles, ends = level_after_hold(mode, 48)
    assert len(ends) == 1
    end = ends[0]
    frozen = cycles[end][2] >> 12

    # the average follows the returned level, which lies within a few steps of the frozen one
    later = [cycles[t][2] >> 12 for t in range(end, len(cycles))]
    assert max(abs(level - frozen) for level in later) <= 4

