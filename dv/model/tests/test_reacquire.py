from bittrue import detector as d
from bittrue import framer as f
from bittrue.beam import ReacquireFlag, grid_confirmed
from test_detector import pr_samples, rll_bits

LOCKED = (0, 1, 1, 1, 0)
PHASE_LOST = (0, 1, 1, 0, 0)


def run_flag(rows, error_high=None, grid=None, **enables):
    """rows are (clear, gain_lock, offset_lock, phase_lock, drift_disable) per cycle, with
    error_high and grid per cycle when given (grid 1 otherwise, a framer with no grid to keep);
    returns reacquire_q in each cycle."""
    flag = ReacquireFlag()
    out = []
    for t, row in enumerate(rows):
        out.append(flag.step(*row, **enables, error_high=error_high[t] if error_high else 0,
                             grid=grid[t] if grid else 1))
    return out


def test_first_lock_starts_no_span():
    rows = [(0, 0, 0, 0, 0)] * 3 + [(0, 1, 0, 0, 0), (0, 1, 1, 0, 0)] + [(0, 1, 1, 1, 0)] * 3
    assert run_flag(rows) == [0] * len(rows)


def test_lock_loss_sets_the_flag_until_every_loop_is_locked():
    locked = (0, 1, 1, 1, 0)
    rows = [locked] * 3 + [(0, 1, 1, 0, 0)] * 4 + [(0, 0, 1, 0, 0)] * 2 + [(0, 1, 1, 0, 0)]
    rows += [locked] * 3

    # the loss is seen in cycle 3 and the flag is 1 from cycle 4; the gain loss of cycle 7
    # changes nothing; all three lock in cycle 10, where the grid is seen, and the flag reads
    # 0 from cycle 12
    assert run_flag(rows) == [0] * 4 + [1] * 8 + [0]


def test_disable_starts_a_span_with_the_lock_bits_already_low():
    # the disable clears both front-end lock bits at the edge at which drift_disable rises
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 0, 0, 1, 1)] + [(0, 0, 0, 1, 0)] * 2
    rows += [(0, 1, 1, 1, 0)] * 3
    assert run_flag(rows) == [0, 0, 0, 1, 1, 1, 1, 0]

    # a disable with every lock bit low and nothing locked yet still starts a span
    rows = [(0, 0, 0, 0, 1)] + [(0, 0, 0, 0, 0)] * 2 + [(0, 1, 1, 1, 0)] * 3
    assert run_flag(rows) == [0, 1, 1, 1, 1, 0]


def test_front_end_lock_loss_alone_starts_no_span():
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 0, 1, 1, 0)] * 2 + [(0, 1, 0, 1, 0)] * 2
    rows += [(0, 0, 0, 1, 0)] * 2 + [(0, 1, 1, 1, 0)]
    assert run_flag(rows) == [0] * len(rows)


def test_front_end_lock_loss_delays_the_end_of_an_open_span():
    rows = [(0, 1, 1, 1, 0)] * 2 + [(0, 1, 1, 0, 0)] + [(0, 0, 1, 1, 0)] * 3
    rows += [(0, 1, 1, 1, 0)] * 3
    assert run_flag(rows) == [0, 0, 0, 1, 1, 1, 1, 1, 0]

    # with the gain loop off, its lock bit does not keep the span open
    assert run_flag(rows, gain_en=0) == [0, 0, 0, 1, 1, 0, 0, 0, 0]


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


def test_error_high_alone_opens_a_span():
    # error_high in cycles 2 to 4 while every loop stays locked: the flag is 1 from cycle 3,
    # the grid of cycle 5 is taken and the flag reads 0 from cycle 7
    rows = [LOCKED] * 9
    error_high = [0, 0, 1, 1, 1, 0, 0, 0, 0]
    assert run_flag(rows, error_high=error_high) == [0, 0, 0, 1, 1, 1, 1, 0, 0]

    # a grid seen while error_high is still up does not count
    grid = [1, 1, 1, 1, 1, 0, 0, 1, 0]
    assert run_flag(rows, error_high=error_high, grid=grid) == [0, 0, 0, 1, 1, 1, 1, 1, 1]

    # error_high with the timing loop switched off still opens a span
    assert run_flag(rows, error_high=error_high, timing_en=0)[3] == 1


def test_span_waits_for_the_grid_after_lock():
    # phase lock is lost in cycle 2 and back from cycle 4; the framer confirms its grid only
    # in cycle 8, so the flag reads 0 from cycle 10
    rows = [LOCKED] * 2 + [PHASE_LOST] * 2 + [LOCKED] * 8
    grid = [0] * 8 + [1] + [0] * 3
    assert run_flag(rows, grid=grid) == [0] * 3 + [1] * 7 + [0] * 2

    # a grid seen before the loops are locked again is forgotten
    grid = [0, 0, 1, 1] + [0] * 8
    assert run_flag(rows, grid=grid) == [0] * 3 + [1] * 9

    # the grid seen while locked is lost with the lock, and a new one is needed
    rows = [LOCKED] * 2 + [PHASE_LOST] + [LOCKED] * 2 + [(0, 0, 1, 1, 0)] + [LOCKED] * 6
    grid = [0] * 4 + [1] + [0] * 4 + [1] + [0] * 2
    assert run_flag(rows, grid=grid) == [0] * 3 + [1] * 8 + [0]

    # a grid that stays up ends the span two cycles after lock
    rows = [LOCKED] * 2 + [PHASE_LOST] * 2 + [LOCKED] * 4
    assert run_flag(rows, grid=[1] * 8) == [0] * 3 + [1] * 3 + [0] * 2


def test_clear_forgets_a_grid_seen():
    rows = [LOCKED] * 2 + [PHASE_LOST] + [LOCKED] + [(1, 1, 1, 1, 0)] + [PHASE_LOST]
    rows += [LOCKED] + [PHASE_LOST] + [LOCKED] * 3
    grid = [0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0]
    # the grid of cycle 3 is taken, and the clear of cycle 4 ends the span anyway; the loss of
    # cycle 7 opens a new span that no later grid closes
    assert run_flag(rows, grid=grid) == [0, 0, 0, 1, 1, 0, 0, 0, 1, 1, 1]


def test_grid_from_the_framer_status():
    assert grid_confirmed(f.SEARCH, 0, 1) == 1
    for state in (f.LOCKED, f.FLYWHEEL, f.LOST):
        assert grid_confirmed(state, 0, 1) == 0
        assert grid_confirmed(state, 1, 1) == 1
        assert grid_confirmed(state, 0, 0) == 1


def test_sync_loss_confirms_no_grid():
    # SYNC_LOST keeps a flywheel grid that no mark has checked, so neither the state nor the
    # sync_lost pulse that enters it ends a span
    assert grid_confirmed(f.LOST, 0, 1) == 0
    assert grid_confirmed(f.FLYWHEEL, 0, 1) == 0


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


def test_realignment_and_slip_confirm_no_grid_with_reacq_confirm():
    assert grid_confirmed(f.LOCKED, 1, 1, realign=1) == 1
    assert grid_confirmed(f.LOCKED, 1, 1, slip=1) == 1
    assert grid_confirmed(f.LOCKED, 1, 1, realign=1, confirm=1) == 0
    assert grid_confirmed(f.LOCKED, 1, 1, slip=1, confirm=1) == 0
    assert grid_confirmed(f.LOCKED, 1, 1, confirm=1) == 1
    assert grid_confirmed(f.SEARCH, 0, 1, confirm=1) == 1
    assert grid_confirmed(f.LOCKED, 1, 0, realign=1, confirm=1) == 1
