import numpy as np
import pytest

from bittrue import timing as tm

PERIOD = 1 << 23


def reference_phasors(errors):
    """Phasors of crossing errors worked in floating point from the definition."""
    steps = np.floor((np.asarray(errors, dtype=float) + 2.0 ** 16) / 2.0 ** 17) % 64
    return np.round(127 * np.exp(2j * np.pi * steps / 64))


def reference_window(crossings, block):
    """Product sum of one window: crossings lists the errors of each strobe of the window."""
    sums = []
    for first in range(0, len(crossings), 1 << block):
        total = sum(reference_phasors(sum(crossings[first:first + (1 << block)], [])), 0j)
        # the block sum is rounded to the nearest integer, halves upward
        sums.append(complex(np.floor(total.real / 2 ** block + 0.5),
                            np.floor(total.imag / 2 ** block + 0.5)))
    products = [np.conj(before) * after for before, after in zip(sums, sums[1:])]
    return sum(products, 0j)


class Member:
    """A timing loop of nrc_rdc4 in PULL_IN, stepped through its loop alone."""

    def __init__(self, block, window):
        self.model = tm.Timing(phasor=True)
        self.cfg = tm.TimingCfg()
        self.hf = tm.HfAid(member=1, pull=1, block=block, window=window)
        self.cycle = 0
        self.results = []

        # the unit's start, which empties the sums with b of the shot
        self.step(hf=tm.HfAid(member=1, pull=1, start=1, block=block, window=window))

    def step(self, error=None, strobe=False, hold=0, hf=None):
        detected = None if error is None else (error, 0)
        self.model.loop(detected, strobe, hold, self.cfg, (2, strobe, 0), hf or self.hf)
        self.cycle += 1

        # hf_o of the next cycle
        out = self.model.beam_out(0, 0)
        if out.phasor:
            self.results.append((self.cycle + 1, out.re, out.im))
        elif out.re or out.im:
            raise AssertionError("phasor values without the pulse")
        return out

    def strobe(self, errors=(), hold=0):
        """One strobe of two cycles; the crossings fall in the first cycle and the second."""
        errors = list(errors) + [None] * (2 - len(errors))
        self.step(errors[0], False, hold)
        self.step(errors[1], True, hold)


def drifting_errors(strobes, drift, rng, jitter=0.0, start=0):
    """One crossing per strobe whose phase moves by drift NCO LSB per strobe."""
    errors = []
    for k in range(strobes):
        value = start + drift * k + jitter * rng.standard_normal()
        wrapped = (int(round(value)) + PERIOD // 2) % PERIOD - PERIOD // 2
        errors.append([wrapped])
    return errors


def test_table_follows_its_definition():
    expected = reference_phasors(np.arange(64) * (1 << 17))
    assert [complex(*tm.PHASORS[p]) for p in range(64)] == list(expected)
    assert all(-127 <= value <= 127 for pair in tm.PHASORS for value in pair)


@pytest.mark.parametrize("error, index", [
    (0, 0), ((1 << 16) - 1, 0), (1 << 16, 1), (-(1 << 16), 0), (-(1 << 16) - 1, 63),
    ((1 << 23) - 1, 0), (-(1 << 23), 0), (3 << 21, 48), (-(1 << 21), 48)])
def test_index_rounds_the_phase_to_the_nearest_of_64_steps(error, index):
    assert tm.phasor_index(error) == index
    # bits 22:16 of the 24-bit error give the same index
    q = (error >> 16) & 127
    assert ((q + 1) % 128) >> 1 == index


@pytest.mark.parametrize("block, drift", [(3, 20000), (3, -45000), (4, 9000), (2, 150000),
                                          (7, 700)])
def test_window_product_sum_matches_a_float_computation(block, drift):
    rng = np.random.default_rng(block * 1000 + abs(drift) % 997)
    window = 8
    member = Member(block, window)
    crossings = drifting_errors(1 << window, drift, rng, jitter=200000.0,
                                start=int(rng.integers(-PERIOD // 2, PERIOD // 2)))

    for errors in crossings:
        member.strobe(errors)
    for _ in range(6):
        member.step()
    assert len(member.results) == 1
    _, re, im = member.results[0]
    expected = reference_window(crossings, block)
    assert (re, im) == (expected.real, expected.imag)

    # the angle of the sum is the drift over one block
    turns = np.angle(complex(re, im)) / (2 * np.pi)
    assert turns == pytest.approx(drift * (1 << block) / PERIOD, abs=0.02)


def test_result_pulse_comes_five_cycles_after_the_window_end():
    member = Member(2, 3)
    errors = drifting_errors(8, 30000, np.random.default_rng(1))
    for error in errors:
        member.step(error[0], False)
        member.step(None, True)
    end = member.cycle
    for _ in range(8):
        member.step()
    assert [cycle for cycle, _, _ in member.results] == [end + 5]
    expected = reference_window(errors, 2)
    assert member.results[0][1:] == (expected.real, expected.imag)


def test_crossing_of_the_closing_cycle_belongs_to_the_block():
    # a block of four strobes, one crossing at phase step 16 in the strobe cycle of each
    member = Member(2, 3)
    quarter = 1 << 21
    for k in range(8):
        member.step(None, False)
        member.step(0 if k < 4 else quarter, True)
    for _ in range(6):
        member.step()
    # (127, 0) x 4 rounds to (127, 0), then (0, 127): the product is (0, 127 x 127)
    assert member.results[0][1:] == (0, 127 * 127)


def test_block_sums_keep_across_a_window_end():
    # windows of one block: the first has no product, every later one has one
    member = Member(2, 2)
    for _ in range(12):
        member.step(None, False)
        member.step(0, True)
    for _ in range(6):
        member.step()
    assert [value for _, *value in member.results] == [[0, 0], [127 * 127, 0],
                                                       [127 * 127, 0]]


def test_hold_empties_the_block_and_forgets_the_one_before():
    member = Member(2, 4)
    quarter = 1 << 21
    for _ in range(4):
        member.strobe([0])
    for _ in range(2):
        member.strobe([quarter])

    # the hold drops the two strobes of the open block; the count goes on after it
    member.step(hold=1)
    member.step(hold=1)
    for _ in range(2):
        member.strobe([quarter])
    for _ in range(8):
        member.strobe([quarter])
    for _ in range(6):
        member.step()
    # blocks after the hold: two strobes, then four, then four; one product between the
    # last two, each block sum (0, 127) or (0, 64) for two crossings
    first = np.floor((2 * 127 + 2) / 4)
    assert first == 64
    assert member.results[0][1:] == (64 * 127 + 127 * 127, 0)


def test_cycle_without_pull_empties_the_window_and_the_pipeline():
    member = Member(2, 3)
    for _ in range(8):
        member.strobe([0])
    # the window ends in the last cycle above; a start two cycles later loses its result
    member.step()
    member.step(hf=tm.HfAid(member=1, pull=1, start=1, block=2, window=3))
    for _ in range(8):
        member.step()
    assert member.results == []

    # pull low in a cycle with a crossing and a strobe counts nothing
    member = Member(2, 3)
    member.step(0, True, hf=tm.HfAid(member=1, pull=0, block=2, window=3))
    for _ in range(8):
        member.strobe([0])
    for _ in range(6):
        member.step()
    assert len(member.results) == 1


def test_loop_outside_pull_in_gives_no_sums():
    member = Member(2, 3)
    member.model.state = tm.ACQUIRE
    for _ in range(16):
        member.strobe([0])
    for _ in range(6):
        member.step()
    assert member.results == []


def test_single_beam_build_has_no_phasor_sums():
    model = tm.Timing()
    cfg = tm.TimingCfg()
    hf = tm.HfAid(pull=1, block=2, window=2)
    for k in range(40):
        model.loop((0, 0), k % 2 == 1, 0, cfg, (2, k % 2 == 1, 0), hf)
        out = model.beam_out(0, 0)
        assert (out.phasor, out.re, out.im) == (0, 0, 0)


def test_hf_pull_register_of_the_four_beam_build():
    from bittrue.core import Core

    core = Core(4)
    core.step([(0, 0)] * 4, [1] * 4)
    assert core.read(0x06C) == 0x0701_3653
    assert core.read(0x074) == 0

    # reserved bits read 0, strobes keep the other bytes, and a busy sequencer refuses
    core.write(0x06C, 0xFFFF_FFFF, 0x5)
    assert core.registers[0x06C] == 0x071F_3677
    core.write(0x06C, 0x0000_0000, 0xF, busy=1)
    assert core.registers[0x06C] == 0x071F_3677
    core.step([(0, 0)] * 4, [1] * 4)
    assert core.read(0x06C) == 0x071F_3677
    assert core.beams[0].timing.sums is not None

    single = Core(1)
    single.write(0x06C, 0x0000_0001, 0xF)
    assert 0x06C not in single.registers
    assert single.beams[0].timing.sums is None
