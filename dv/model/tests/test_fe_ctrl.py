import math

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
    out = [model.step((0, 0)) for _ in range(200)]

    # drop_level_q = DB[0] + 128 - 128 = 128 < 260 once warm_q is 1 (cycle 65), so the
    # dropout flag and defect_o rise at the edge closing cycle 65, before the first tick
    defect = [o.defect for o in out]
    assert defect.index(1) == 66 and all(defect[66:])
    assert {(o.gain_code, o.offset_code) for o in out} == {(128, 0)}


def test_dropout_detection_delay_bound():
    cfg = FeCfg(gain_en=0, offset_en=0, defect_mask=1)
    model = FeCtrl()
    start = 300
    defect = []
    for t in range(400):
        amplitude = 48 if t < start else 1
        defect.append(model.step(square(t, amplitude), cfg=cfg).defect)
    assert not any(defect[:start])

    # W = 8 cycles at dropout_win_shift 1, bound 2W + 6
    first = defect.index(1)
    assert start + 8 <= first <= start + 2 * 8 + 6
    assert all(defect[first:])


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


def test_no_repeated_holds_after_a_6db_level_drop():
    import numpy as np

    import channel

    params = channel.ChannelParams(bits=9000, seed=3, snr_db=26, defects=[
        {"type": "drift", "start": 3000, "length": 200, "gain_db": -6.0, "centre": 0.0}])
    case = channel.synthesize(params)
    model = FeCtrl()
    gain, offset = 128, 0
    defect = []
    for pair in case.samples.reshape(-1, 2):
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        adc = [int(np.clip(np.round(v * scale + 0.5 * offset), -128, 127)) for v in pair]
        out = model.step(adc)
        gain, offset = out.gain_code, out.offset_code
        defect.append(out.defect)

    # a track 6 dB weaker is not an off-track condition, so once the loop has followed the
    # change no defect remains
    settled = case.bit_cycle(3200) + 4000
    assert sum(defect[settled:]) == 0
