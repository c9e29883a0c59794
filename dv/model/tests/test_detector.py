import numpy as np

from bittrue import detector as d


def pr_samples(bits, taps=(3, 4, 4, 3, 0)):
    out = []
    for k in range(len(bits)):
        window = [bits[k - i] if k - i >= 0 else 0 for i in range(5)]
        out.append(4 * sum(t * (2 * b - 1) for t, b in zip(taps, window)))
    return out


def rll_bits(count, seed, min_run=3):
    rng = np.random.default_rng(seed)
    bits = []
    value = 0
    while len(bits) < count:
        bits += [value] * int(rng.integers(min_run, 9))
        value ^= 1
    return bits[:count]


def test_trellis_matches_state_table():
    trellis = d.Trellis(d.Target())
    names = [format(s, "04b") for s in trellis.states]
    assert names == ["0000", "0001", "0011", "0110", "0111", "1000", "1001", "1100",
                     "1110", "1111"]
    predecessors = [[p for p, _, _ in slots] for slots in trellis.slots]
    assert predecessors == [[0, 5, 7], [0, 5, 7], [0, 5, 7], [1, 6], [1, 6], [3, 8], [3, 8],
                            [2, 4, 9], [2, 4, 9], [2, 4, 9]]
    disabled = {(i, slot) for i, slots in enumerate(trellis.slots)
                for slot, (_, _, enabled) in enumerate(slots) if not enabled}
    expected = {(2, 2), (4, 1), (5, 0), (7, 0)} | {(3, 0), (3, 1), (6, 0), (6, 1)}
    assert disabled == expected
    assert [trellis.enabled[i] for i in (3, 6)] == [False, False]

    run2 = d.Trellis(d.Target(min_run3=0))
    assert all(run2.enabled) and all(e for slots in run2.slots for _, _, e in slots)


def test_levels_and_branch_metric():
    taps = d.Target().taps
    assert d.level(0b00111, taps) == 4 * (3 + 4 + 4 - 3)
    assert d.level(0b11111, taps) == 56 and d.level(0b00000, taps) == -56
    five = d.Target(tap_a=1, tap_b=2, tap_c=3, five_tap=1).taps
    assert d.level(0b10000, five) == 4 * (-1 - 2 - 3 - 2 + 1)
    assert d.branch_metric(10, -24) == 144
    assert d.branch_metric(100, -56) == 496
    assert d.branch_metric(-3, 0) == 1


def test_noiseless_bits_and_saturated_llrs():
    bits = rll_bits(400, 1)
    out, tentative = d.detect(pr_samples(bits))
    assert len(out) == 400 - d.DETECT_LATENCY
    assert [o.bit for o in out] == bits[:len(out)]
    assert tentative[:300] == bits[:300]

    # reliability 255 at scale 2 gives 510 / 16, saturated to 31
    later = out[60:]
    assert all(abs(o.llr) == 31 and o.erasure == 0 for o in later)
    assert all((o.llr < 0) == (o.bit == 1) for o in later)


def test_erasure_span_from_guards():
    bits = rll_bits(300, 2)
    defects = [0] * 300
    defects[100] = 1
    cfg = d.SovaCfg(llr_scale=2, guard_pre=16, guard_post=8)
    out, _ = d.detect(pr_samples(bits), defects, cfg=cfg)
    erased = [k for k, o in enumerate(out) if o.erasure]
    assert erased == list(range(84, 109))
    assert all(out[k].llr == 0 for k in erased)
    assert out[100].defect == 1 and out[99].defect == 0
    assert [o.bit for o in out] == bits[:len(out)]


def test_run_length_guard_example():
    detector = d.Detector()
    flipped = [detector.guard(bit, 200) for bit in [0, 0, 0, 1, 0, 0, 0]]
    assert flipped == [(0, 200), (0, 200), (0, 200), (1, 200), (1, 0), (1, 0), (0, 200)]


def test_output_and_tentative_timing():
    bits = rll_bits(200, 3)
    samples = pr_samples(bits)

    # strobes on odd cycles only, with a burst of back-to-back strobes in the middle
    cycles = []
    arrival = []
    for k, sample in enumerate(samples):
        if not 80 <= k < 120:
            cycles.append((0, 0, 0, 0))
        arrival.append(len(cycles))
        cycles.append((1, sample, 0, 0))
    cycles += [(0, 0, 0, 0)] * 40
    bit_out, tentative_out = d.detect_cycles(cycles)
    for k in range(200 - d.DETECT_LATENCY):
        assert bit_out[arrival[k + 64] + 2].bit == bits[k]
    assert len(bit_out) == 200 - d.DETECT_LATENCY
    assert tentative_out[arrival[9] + 12] == bits[0]
    assert tentative_out[arrival[9] + 13] == bits[1]
    assert tentative_out[arrival[11] + 12] == bits[2]


def test_flush_restarts_strobe_count():
    bits = rll_bits(200, 4)
    samples = pr_samples(bits)
    cycles = [(1, s, 0, 0) for s in samples[:100]] + [(1, 0, 0, 1)]
    cycles += [(1, s, 0, 0) for s in samples] + [(0, 0, 0, 0)] * 4
    bit_out, _ = d.detect_cycles(cycles)
    # strobe 99 would leave in cycle 101, after the flush of cycle 100
    before = sorted(c for c in bit_out if c <= 101)
    assert before == list(range(66, 101))
    after = sorted(c for c in bit_out if c > 101)
    assert after[0] == 101 + 64 + 2 and bit_out[after[0]].bit == bits[0]
    assert len(after) == 200 - 64
