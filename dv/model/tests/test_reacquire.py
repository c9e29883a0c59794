from bittrue import detector as d
from bittrue.beam import ReacquireFlag
from test_detector import pr_samples, rll_bits


def run_flag(rows, **enables):
    """rows are (clear, gain_lock, offset_lock, phase_lock, drift_disable) per cycle; returns
    reacquire_q in each cycle."""
    flag = ReacquireFlag()
    return [flag.step(*row, **enables) for row in rows]


def test_first_lock_starts_no_span():
    rows = [(0, 0, 0, 0, 0)] * 3 + [(0, 1, 0, 0, 0), (0, 1, 1, 0, 0)] + [(0, 1, 1, 1, 0)] * 3
    assert run_flag(rows) == [0] * len(rows)


def test_lock_loss_sets_the_flag_until_every_loop_is_locked():
    locked = (0, 1, 1, 1, 0)
    rows = [locked] * 3 + [(0, 1, 1, 0, 0)] * 4 + [(0, 0, 1, 0, 0)] * 2 + [(0, 1, 1, 0, 0)]
    rows += [locked] * 3

    # the loss is seen in cycle 3 and the flag is 1 from cycle 4; the gain loss of cycle 7
    # changes nothing, and the flag reads 0 from cycle 11, one cycle after all three lock
    assert run_flag(rows) == [0] * 4 + [1] * 7 + [0] * 2


def test_disable_starts_a_span_with_the_lock_bits_already_low():
    # the disable clears both front-end lock bits at the edge at which drift_disable rises
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 0, 0, 1, 1)] + [(0, 0, 0, 1, 0)] * 2
    rows += [(0, 1, 1, 1, 0)] * 2
    assert run_flag(rows) == [0, 0, 0, 1, 1, 1, 0]

    # a disable with every lock bit low and nothing locked yet still starts a span
    rows = [(0, 0, 0, 0, 1)] + [(0, 0, 0, 0, 0)] * 2 + [(0, 1, 1, 1, 0)] * 2
    assert run_flag(rows) == [0, 1, 1, 1, 0]


def test_front_end_lock_loss_alone_starts_no_span():
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 0, 1, 1, 0)] * 2 + [(0, 1, 0, 1, 0)] * 2
    rows += [(0, 0, 0, 1, 0)] * 2 + [(0, 1, 1, 1, 0)]
    assert run_flag(rows) == [0] * len(rows)


def test_front_end_lock_loss_delays_the_end_of_an_open_span():
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 1, 1, 0, 0)] + [(0, 0, 1, 1, 0)] * 3
    rows += [(0, 1, 1, 1, 0)] * 2
    assert run_flag(rows) == [0, 0, 0, 1, 1, 1, 1, 0]

    # with the gain loop off, its lock bit does not keep the span open
    assert run_flag(rows, gain_en=0) == [0, 0, 0, 1, 0, 0, 0, 0]


def test_timing_loop_switched_off_starts_no_span():
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 1, 1, 0, 0)] * 4
    assert run_flag(rows, timing_en=0) == [0] * 6


def test_datapath_clear_ends_a_span_and_forgets_phase_lock():
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 1, 1, 0, 0)] * 2 + [(1, 1, 1, 1, 0)]
    rows += [(0, 1, 1, 0, 0)] * 3

    # phase lock of the clear cycle is not kept, so the loss after it is not seen
    assert run_flag(rows) == [0, 0, 0, 1, 1, 0, 0, 0]

    # once phase lock has been seen again, its loss starts a new span
    rows += [(0, 1, 1, 1, 0), (0, 1, 1, 0, 0), (0, 1, 1, 0, 0)]
    assert run_flag(rows)[-3:] == [0, 0, 1]


def test_reacquire_erases_with_the_guards():
    bits = rll_bits(400, seed=5)
    samples = pr_samples(bits)
    flags = [0] * len(samples)
    for k in range(150, 160):
        flags[k] = 1
    out, _ = d.detect(samples, reacquire=flags)
    clean, _ = d.detect(samples)

    # strobe k is unreliable from 150 to 159, so bits 150 - 16 to 159 + 8 are erased
    erased = [k for k, bit in enumerate(out) if bit.erasure]
    assert erased == list(range(134, 168))
    assert all(out[k].llr == 0 for k in erased)
    assert all(bit.defect == 0 for bit in out)
    assert [bit.bit for bit in out] == [bit.bit for bit in clean]
    assert all(out[k].llr == clean[k].llr for k in range(len(out)) if k not in erased)


def test_reacquire_and_defect_spans_merge():
    samples = pr_samples(rll_bits(300, seed=8))
    defects = [1 if 100 <= k < 104 else 0 for k in range(len(samples))]
    flags = [1 if 104 <= k < 110 else 0 for k in range(len(samples))]
    out, _ = d.detect(samples, defects=defects, reacquire=flags)
    assert [k for k, bit in enumerate(out) if bit.erasure] == list(range(84, 118))
    assert [k for k, bit in enumerate(out) if bit.defect] == list(range(100, 104))


def test_reacquire_flag_reaches_the_detector_cycles():
    cycles = [(1, s, 0, 0, 1 if 60 <= t < 62 else 0)
              for t, s in enumerate(pr_samples(rll_bits(200, seed=2)))]
    bit_out, _ = d.detect_cycles(cycles)
    erased = sorted(k for k, bit in enumerate(bit_out[c] for c in sorted(bit_out)) if bit.erasure)
    assert erased == list(range(44, 70))
