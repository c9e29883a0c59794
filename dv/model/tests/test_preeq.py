from bittrue import preeq
from bittrue.preeq import Preeq


def run(model, cycles, changes=None):
    """cycles: list of adc pairs; changes: {cycle: dict of step arguments}."""
    outputs = []
    for t, pair in enumerate(cycles):
        arguments = (changes or {}).get(t, {})
        outputs.append(model.step(pair, **arguments))
    return outputs


def test_rounding_examples():
    assert preeq.round_sample(-128) == 0
    assert preeq.round_sample(-129) == -1
    assert preeq.round_sample(128) == 1
    assert preeq.round_sample(511 * 256 + 127) == 511
    assert preeq.round_sample(600 * 256) == 511
    assert preeq.round_sample(-600 * 256) == -512


def test_reset_bank_passes_samples_after_five_cycles():
    pairs = [(3 * t, -3 * t - 1) for t in range(12)]
    out = run(Preeq(), pairs)
    for t in range(5):
        assert out[t].lanes.valid == 0
    for t in range(5, 12):
        assert out[t].lanes.valid == 1
        assert (out[t].lanes.sample0, out[t].lanes.sample1) == pairs[t - 5]


def test_two_tap_filter_at_4x():
    # c[0] = 0.5, c[1] = -0.25, swapped in with an unchanged cutoff (no delay)
    model = Preeq()
    changes = {0: {"coef_write": (0, 128)}, 1: {"coef_write": (1, 0x3C0)}, 2: {"swap": 8}}
    pairs = [(0, 0)] * 3 + [(10, 3), (-7, 20), (0, 0)] + [(0, 0)] * 6
    out = run(model, pairs, changes)

    # pair of cycle 3: x[6] = 10, x[7] = 3, history x[5] = 0
    # A0 = 128*10 - 64*0 = 1280 -> 5, A1 = 128*3 - 64*10 = -256 -> -1
    assert (out[8].lanes.sample0, out[8].lanes.sample1) == (5, -1)

    # pair of cycle 4: A0 = 128*(-7) - 64*3 = -1088 -> -4, A1 = 128*20 - 64*(-7) = 3008 -> 12
    assert (out[9].lanes.sample0, out[9].lanes.sample1) == (-4, 12)
    assert out[3].active[:2] == [128, -64]


def test_swap_with_new_cutoff_waits_for_afe_latency():
    model = Preeq()
    r = 2
    changes = {0: {"coef_write": (0, 64)}, r: {"swap": 5, "afe_latency": 3, "settle_span": 4}}
    for t in range(r + 1, 40):
        changes.setdefault(t, {})["settle_span"] = 4
    out = run(model, [(100, 100)] * 40, changes)
    assert out[r].cutoff == 8 and out[r + 1].cutoff == 5
    assert [out[t].swap_pending for t in range(r, r + 6)] == [0, 1, 1, 1, 0, 0]

    # first pair with the new bank is s = r + 1 + 3, seen on the lanes at s + 5
    s = r + 4
    assert out[s + 4].lanes.sample0 == 100
    assert out[s + 5].lanes.sample0 == 25
    assert [out[t].settle for t in range(s + 4, s + 11)] == [0, 1, 1, 1, 1, 0, 0]


def test_write_ignored_while_pending():
    model = Preeq()
    changes = {1: {"swap": 3, "afe_latency": 4}, 2: {"coef_write": (0, 7)}}
    out = run(model, [(0, 0)] * 10, changes)
    assert out[9].shadow[0] == 256 and out[9].active[0] == 256


def test_flush_pulse():
    model = Preeq()
    f = 8
    pairs = [(t + 1, -(t + 1)) for t in range(20)]
    out = run(model, pairs, {f: {"flush": 1}})
    # valid needs flush low in cycles t to t + 4 for the pair of cycle t
    assert [out[t].lanes.valid for t in range(f, f + 7)] == [1, 0, 0, 0, 0, 0, 1]
    assert out[f + 6].lanes.sample0 == pairs[f + 1][0]
    assert out[f + 6].lanes.sample1 == pairs[f + 1][1]


def test_mode_change_clears_history_and_pulses():
    model = Preeq()
    changes = {0: {"coef_write": (0, 0)}, 1: {"coef_write": (1, 256)},
               2: {"swap": 8, "mode_req": preeq.MODE_8X}}
    for t in range(2, 16):
        changes.setdefault(t, {})["mode_req"] = preeq.MODE_8X
    pairs = [(t + 1, t + 50) for t in range(16)]
    out = run(model, pairs, changes)

    # 8x with c[1] = 1.0 takes x[2t] (lane 0 of the same pair)
    s = 3
    assert out[s + 5].mode_flush == 1 and out[s + 4].mode_flush == 0
    assert out[s + 5].lanes.mode == preeq.MODE_8X and out[s + 4].lanes.mode == preeq.MODE_4X
    assert (out[s + 5].lanes.sample0, out[s + 5].lanes.sample1) == (pairs[s][0], 0)


def test_back_to_back_swaps_keep_the_hold():
    # requests in 2 and 6 with the reset cutoff, so s = 3 and s = 7
    model = Preeq()
    changes = {2: {"swap": 8}, 6: {"swap": 8}}
    for t in range(40):
        changes.setdefault(t, {})["settle_span"] = 40 if t < 11 else 2
    out = run(model, [(0, 0)] * 40, changes)

    # s = 3 reads 40 in cycle 7 (high 8 to 47) and decides 8 to 11; s = 7 reads 2 in cycle 11
    # (high 12 to 13) and decides from 12 on, which cuts the first span short
    settle = [out[t].settle for t in range(40)]
    assert settle[:8] == [0] * 8
    assert settle[8:14] == [1] * 6
    assert settle[14:] == [0] * 26


def test_back_to_back_swaps_restart_the_span():
    model = Preeq()
    changes = {2: {"swap": 8}, 6: {"swap": 8}}
    for t in range(60):
        changes.setdefault(t, {})["settle_span"] = 40
    out = run(model, [(0, 0)] * 60, changes)
    assert [t for t in range(60) if out[t].settle] == list(range(8, 52))


def test_two_mode_changes_five_cycles_apart():
    # bank 1 and then bank 0 get c[0] = c[1] = 1.0 before their swaps
    model = Preeq()
    changes = {0: {"coef_write": (1, 256)}, 2: {"swap": 8}, 3: {"coef_write": (1, 256)},
               7: {"swap": 8}}
    for t in range(20):
        changes.setdefault(t, {})["mode_req"] = preeq.MODE_8X if 2 <= t < 7 else preeq.MODE_4X
    pairs = [(t + 1, 10 * (t + 1)) for t in range(20)]
    out = run(model, pairs, changes)

    # swaps take effect at the end of 2 and 7, so s = 3 (to 8x) and s = 8 (back to 4x)
    assert [t for t in range(20) if out[t].mode_flush] == [8, 13]
    assert [out[t].lanes.mode for t in range(5, 16)] == [0] * 3 + [1] * 5 + [0] * 3
    assert all(out[t].lanes.valid for t in range(5, 20))

    # 4x pass-through before the first swap, pair 2 is (3, 30)
    assert (out[7].lanes.sample0, out[7].lanes.sample1) == (3, 30)

    # 8x, A0 = x[2t+1] + x[2t] from a cleared history: pair 3 (4, 40) gives 44, pair 7 gives 88
    assert (out[8].lanes.sample0, out[8].lanes.sample1) == (44, 0)
    assert (out[12].lanes.sample0, out[12].lanes.sample1) == (88, 0)

    # back at 4x with a cleared history: pair 8 (9, 90) gives A0 = 9 + 0, A1 = 90 + 9
    assert (out[13].lanes.sample0, out[13].lanes.sample1) == (9, 99)

    # pair 9 (10, 100): A0 = 10 + x[17] = 10 + 90
    assert (out[14].lanes.sample0, out[14].lanes.sample1) == (100, 110)
