from bittrue.posteq import EqSample
from bittrue.xtc import ALIGN_CYCLES, EQ_DELAY, MAIN_DELAY, Neighbour, RefSample, TapWrite, Xtc, \
    XtcCfg, skew_offset

LOCKED = [Neighbour(1, 1, 0), Neighbour(1, 1, 0)]


def run(model, samples, references, cfg, gap=0):
    """One strobe per sample, each reference given ALIGN_CYCLES before its strobe."""
    cycles = []
    for y, r in zip(samples, references):
        cycles.append((y, r))
        cycles += [(None, None)] * gap
    cycles += [(None, None)] * 20
    out = []
    decide = None
    for index in range(len(cycles)):
        ahead = index + ALIGN_CYCLES
        ref = cycles[ahead][1] if ahead < len(cycles) else None
        refs = [RefSample(1, 0, ref) if ref is not None else RefSample()] * 2
        y = cycles[index][0]
        eq = EqSample(1, y, 0) if y is not None else EqSample()
        out.append(model.step(cfg=cfg, neighbours=LOCKED, refs=refs, eq=eq, tentative=decide))
        decide = 1 if out[-1].eq.valid else None
    return out


def write(model, neighbour, index, value):
    model.step(tap_write=TapWrite(1, neighbour, index, value))


def test_skew_offset_clamps():
    assert skew_offset(0) == 13
    assert skew_offset(8) == 5
    assert skew_offset(15) == 5
    assert skew_offset(0x18) == 21
    assert skew_offset(0x10) == 21


def test_pass_through_latency_and_ticks():
    out = run(Xtc(), list(range(30)), [0] * 30, XtcCfg(subtract=0))
    valid = [(t, o.eq.sample) for t, o in enumerate(out) if o.eq.valid]
    # input strobe 10 in cycle 10 releases y[0] eight cycles later
    assert valid[0] == (MAIN_DELAY + 8, 0)
    assert [s for _, s in valid] == list(range(30 - MAIN_DELAY))
    assert [t for t, o in enumerate(out) if o.tick] == list(range(1, 31))


def test_centre_tap_subtracts_aligned_reference_with_rounding():
    model = Xtc()
    write(model, 0, 2, 0x2000)
    # the first ALIGN_CYCLES strobes have no reference. Skew 0 aligns tap 2 with the
    # reference EQ_DELAY strobes before the sample: z = y - r / 2, rounded half up
    references = [0] * ALIGN_CYCLES + [3, -3, 20, -20, 1] * 5
    out = run(model, [50] * len(references), references, XtcCfg(subtract=1))
    samples = [o.eq.sample for o in out if o.eq.valid]
    first = ALIGN_CYCLES + EQ_DELAY
    assert samples[:first] == [50] * first
    assert samples[first:first + 5] == [49, 52, 40, 60, 50]


def test_adapt_without_subtract_keeps_taps():
    samples = [(37 * k) % 200 - 100 for k in range(60)]
    references = [(53 * k) % 400 - 200 for k in range(60)]
    moved = {}
    for subtract in (0, 1):
        cfg = XtcCfg(subtract=subtract, adapt=1, mu_shift=4, leak_shift=0)
        out = run(Xtc(), samples, references, cfg)
        assert sum(o.error_valid for o in out) == 60 - MAIN_DELAY
        moved[subtract] = any(o.coef != out[0].coef for o in out)
    assert moved == {0: False, 1: True}


def test_swap_clears_taps_and_snapshots_and_beats_a_write():
    model = Xtc()
    write(model, 1, 3, 0x1234)
    write(model, 0, 3, 0x0100)
    swap = [Neighbour(1, 1, 0), Neighbour(1, 1, 1)]
    model.step(neighbours=swap)
    assert model.step(neighbours=LOCKED, tap_write=TapWrite(1, 1, 3, 0x0777)).clear == [0, 1]
    out = model.step()
    assert out.coef[1] == [0] * 5
    assert model.step(neighbours=LOCKED).clear == [0, 0]
    assert out.coef[0][3] == 0x0100
    assert model.snap_old[1] == [0] * 5 and model.snap_new[1] == [0] * 5
