from bittrue import posteq
from bittrue.posteq import LmsCfg, Posteq


def run(model, cycles, cfg, **fixed):
    """cycles: list of dicts with strobe, tentative, hold_defect, hold_settle, flush."""
    out = []
    for item in cycles:
        out.append(model.step(cfg=cfg, **fixed, **item))
    return out


def test_reset_init_and_five_strobe_delay():
    cfg = LmsCfg(lms_en=0)
    cycles = [{"strobe": (10 * (k + 1), 0)} for k in range(12)] + [{}] * 10
    out = run(Posteq(), cycles, cfg)

    # acc is 0 in the first cycle and takes coef_init at its end
    assert out[0][1] == [0] * 11
    assert out[1][1] == [0, 0, 0, 0, 0, 0x4000, 0, 0, 0, 0, 0]

    # strobe 0 was filtered with the coefficients of cycle 1; strobe k leaves in cycle k + 8
    valid = [(t, eq.sample) for t, (eq, _) in enumerate(out) if eq.valid]
    assert valid[0] == (8, 0)
    assert [sample for _, sample in valid[5:12]] == [10, 20, 30, 40, 50, 60, 70]
    assert [t for t, _ in valid] == list(range(8, 20))


def test_rounding_and_clamp():
    cfg = LmsCfg(lms_en=0, coef_init=[0x6000] + [0] * 10)
    cycles = [{"strobe": (s, 0)} for s in (1, -1, 3, 100, -100)] + [{}] * 10
    out = run(Posteq(), [{}] + cycles, cfg)
    samples = [eq.sample for eq, _ in out if eq.valid]

    # 1.5 x: 1.5 -> 2, -1.5 -> -1 (half up), 4.5 -> 5, 150 -> 127, -150 -> -128
    assert samples == [2, -1, 5, 127, -128]


def test_one_lms_update_by_hand():
    cfg = LmsCfg(lms_en=1, mu_shift=4, leak_shift=0, coef_init=[0] * 11)
    cycles = [{}, {"strobe": (50, 0)}] + [{}] * 7 + [{"tentative": 1}] + [{}] * 8
    out = run(Posteq(), cycles, cfg)

    # y = 0 leaves in cycle 9, the decision arrives in cycle 9 with b_k-1..4 = 0:
    # level = 4 (3 (1 - 1) + 4 (-1 - 1)) = -32, e = level - y = -32,
    # g[0] = ((-32 x 50) << 14) >> 4 = -1638400, applied at the end of cycle 13
    assert out[9][0].valid == 1 and out[9][0].sample == 0
    assert out[13][1][0] == 0
    assert out[14][1][0] == -1638400 >> 16 == -25
    assert out[14][1][1:] == [0] * 10


def test_hold_freezes_and_defect_restores_snapshot():
    cfg = LmsCfg(lms_en=1, mu_shift=4, leak_shift=0, coef_init=[0] * 11)
    model = Posteq()
    cycles = [{}, {"strobe": (50, 0)}] + [{}] * 7 + [{"tentative": 1, "hold_settle": 1}]
    cycles += [{"hold_settle": 1}] * 6 + [{}] * 200
    out = run(model, cycles, cfg)
    assert all(c == [0] * 11 for _, c in out)

    # the snapshots hold coef_init, a defect hold restores it over a changed accumulator
    model.acc[3] = 123 << 16
    eq, coef = model.step(cfg=cfg, hold_defect=1)
    assert coef[3] == 123
    eq, coef = model.step(cfg=cfg, hold_defect=1)
    assert coef[3] == 0


def test_target_level_formula():
    assert posteq.target_level(1, [1, 1, 1], (3, 4, 0), 0) == 56
    assert posteq.target_level(1, [1, 0, 0, 0], (3, 4, 0), 0) == 4 * (3 * 0 + 4 * 0)
    assert posteq.target_level(1, [0, 0, 0, 0], (1, 2, 3), 1) == 4 * (1 * 0 - 4 - 3)


def test_update_waits_for_adapt():
    cfg = LmsCfg(lms_en=1, mu_shift=4, leak_shift=0, coef_init=[0] * 11)
    cycles = [{}, {"strobe": (50, 0)}] + [{}] * 7 + [{"tentative": 1}] + [{}] * 8

    # the update of test_one_lms_update_by_hand, with adapt low only in the cycle that applies it
    for low in (12, 13, 14):
        model = Posteq()
        out = [model.step(cfg=cfg, adapt=int(t != low), **item) for t, item in enumerate(cycles)]
        expected = 0 if low == 13 else -25
        assert out[-1][1][0] == expected, low
