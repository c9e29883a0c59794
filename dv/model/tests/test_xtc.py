import pytest

from bittrue.posteq import EqSample
from bittrue.xtc import ALIGN_CYCLES, EQ_DELAY, MAIN_DELAY, Neighbour, RefSample, TapWrite, Xtc, \
    XtcCfg, skew_offset

# main delay of each legal tap count, from the unit document
MAIN_DELAYS = {3: 9, 5: 10, 7: 11}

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


def test_default_is_five_taps():
    assert Xtc().taps == 5 and MAIN_DELAY == MAIN_DELAYS[5]


@pytest.mark.parametrize("taps", [1, 2, 4, 6, 8, 9])
def test_illegal_tap_count_is_refused(taps):
    with pytest.raises(ValueError):
        Xtc(taps)


@pytest.mark.parametrize("taps", sorted(MAIN_DELAYS))
def test_pass_through_latency_and_ticks(taps):
    delay = MAIN_DELAYS[taps]
    out = run(Xtc(taps), list(range(30)), [0] * 30, XtcCfg(subtract=0))
    valid = [(t, o.eq.sample) for t, o in enumerate(out) if o.eq.valid]
    # input strobe S in cycle S releases y[0] eight cycles later
    assert valid[0] == (delay + 8, 0)
    assert [s for _, s in valid] == list(range(30 - delay))
    assert [t for t, o in enumerate(out) if o.tick] == list(range(1, 31))
    assert all(len(row) == taps for o in out for row in o.coef)


@pytest.mark.parametrize("taps", sorted(MAIN_DELAYS))
def test_centre_tap_subtracts_aligned_reference_with_rounding(taps):
    model = Xtc(taps)
    write(model, 0, (taps - 1) // 2, 0x2000)
    # the first ALIGN_CYCLES strobes have no reference. Skew 0 aligns the centre tap with the
    # reference EQ_DELAY strobes before the sample: z = y - r / 2, rounded half up
    references = [0] * ALIGN_CYCLES + [3, -3, 20, -20, 1] * 5
    out = run(model, [50] * len(references), references, XtcCfg(subtract=1))
    samples = [o.eq.sample for o in out if o.eq.valid]
    first = ALIGN_CYCLES + EQ_DELAY
    assert samples[:first] == [50] * first
    assert samples[first:first + 5] == [49, 52, 40, 60, 50]


@pytest.mark.parametrize("taps", sorted(MAIN_DELAYS))
def test_every_tap_meets_its_reference(taps):
    # with skew 0, tap m of output t meets r[t - 5 + centre - m]
    centre = (taps - 1) // 2
    references = [0] * ALIGN_CYCLES + [30 * (k % 7) - 90 for k in range(40)]
    samples = [0] * len(references)
    for index in range(taps):
        model = Xtc(taps)
        write(model, 1, index, -0x4000)
        values = [o.eq.sample for o in run(model, samples, references, XtcCfg(subtract=1))
                  if o.eq.valid]
        assert len(values) == len(samples) - MAIN_DELAYS[taps]
        wanted = []
        for t in range(len(values)):
            source = t - EQ_DELAY + centre - index
            wanted.append(references[source] if 0 <= source < len(references) else 0)
        assert values == wanted, index
        assert sum(1 for v in values if v != 0) > 15


@pytest.mark.parametrize("taps", sorted(MAIN_DELAYS))
def test_adapt_without_subtract_keeps_taps(taps):
    samples = [(37 * k) % 200 - 100 for k in range(60)]
    references = [(53 * k) % 400 - 200 for k in range(60)]
    moved = {}
    for subtract in (0, 1):
        cfg = XtcCfg(subtract=subtract, adapt=1, mu_shift=4, leak_shift=0)
        out = run(Xtc(taps), samples, references, cfg)
        assert sum(o.error_valid for o in out) == 60 - MAIN_DELAYS[taps]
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
