from types import SimpleNamespace

from bittrue import framer as f
from bittrue.beam import Beam
from bittrue.preeq import Lanes


class Script:
    """Stands in for the units around the flags of a beam, with lock bits, LMS error and
    framer status given per cycle."""

    def __init__(self, cycles, phase_lock=None, error=None, state=f.LOCKED, found=(), lost=(),
                 realign=(), slip=()):
        self.phase_lock = phase_lock or [1] * cycles
        self.errors = error or [None] * cycles
        self.states = state if isinstance(state, list) else [state] * cycles
        self.found = found
        self.lost = lost
        self.realign = realign
        self.slip = slip
        self.erase = []
        self.cycle = 0
        self.error = None
        self.mode = 0
        self.model = None

    # front end and pre-equalizer
    def fe_step(self, *args, **kwargs):
        return SimpleNamespace(gain_lock=1, offset_lock=1, defect=0, drift_disable=0,
                               gain_code=100, offset_code=0)

    def preeq_step(self, *args, **kwargs):
        return SimpleNamespace(lanes=Lanes(), mode_flush=0, settle=0, cutoff=0, swap_pending=0)

    def timing_step(self, *args, **kwargs):
        status = {"phase_lock": self.phase_lock[self.cycle], "freq_lock": 1}
        return None, None, 0, None, status

    def posteq_step(self, *args, **kwargs):
        self.error = self.errors[self.cycle]
        return None, None

    # detector, the reacquire_i of the soft-output unit
    def detector_step(self, t, eq, flush, target, cfg, reacquire=0, tick=0):
        self.erase.append(reacquire)
        self.cycle += 1
        return None, None

    def tentative(self, t):
        return None

    # framer status
    def state(self):
        return self.states[self.cycle]

    def events(self, t):
        return int(t in self.found), int(t in self.lost)

    def found_events(self, t):
        return f.Events(sync_found=int(t in self.found), sync_lost=int(t in self.lost),
                        realign=int(t in self.realign), slip=int(t in self.slip))

    def output(self, t):
        return None

    def framer_step(self, *args, **kwargs):
        pass


def scripted_beam(script, reacq_level=0, confirm=0):
    beam = Beam()
    beam.registers.write(0x04C, 0x0080_0580 | reacq_level << 24 | confirm << 12)

    # fade flag off, so that reacquire_i shows the reacquisition flag alone
    sova = beam.registers.g(0x068)
    beam.registers.write(0x068, sova & ~(0x3F << 24))
    beam.registers.write(0x008, 1 << 8)
    beam.beam_flush = False
    beam.fe = SimpleNamespace(step=script.fe_step)
    beam.preeq = SimpleNamespace(step=script.preeq_step, mode=0)
    beam.timing = SimpleNamespace(step=script.timing_step, hf_out=None)
    beam.posteq = script
    beam.posteq.step = script.posteq_step
    beam.detector = SimpleNamespace(step=script.detector_step, tentative=script.tentative)
    beam.framer = SimpleNamespace(state=script.state, events=script.events,
                                  found_events=script.found_events, output=script.output,
                                  step=script.framer_step, model=None)
    return beam


def run(script, cycles, reacq_level=0, confirm=0):
    beam = scripted_beam(script, reacq_level, confirm)
    for _ in range(cycles):
        beam.step((0, 0))
    return script.erase


def test_span_ends_after_the_sync_found_of_the_framer():
    # phase lock is lost in cycle 3 and back in cycle 5; the framer stays locked and its
    # sync_found pulse is on status_o in cycle 10, so reacquire_i is 1 from cycle 4 to 11
    phase_lock = [1, 1, 1, 0, 0] + [1] * 11
    script = Script(16, phase_lock=phase_lock, found={10})
    assert run(script, 16) == [0] * 4 + [1] * 8 + [0] * 4

    # a framer in SYNC_SEARCH has no grid to keep, so the span ends two cycles after lock
    script = Script(16, phase_lock=phase_lock, state=f.SEARCH)
    assert run(script, 16) == [0] * 4 + [1] * 3 + [0] * 9


def test_span_outlasts_a_sync_loss_until_the_realignment():
    # phase lock is lost in cycle 3 and back in cycle 5; the framer misses its marks and
    # enters SYNC_LOST with sync_lost in cycle 8, and realigns with sync_found in cycle 14, so
    # reacquire_i is 1 from cycle 4 to 15
    phase_lock = [1, 1, 1, 0, 0] + [1] * 15
    state = [f.FLYWHEEL] * 8 + [f.LOST] * 6 + [f.LOCKED] * 6
    script = Script(20, phase_lock=phase_lock, state=state, lost={8}, found={14})
    assert run(script, 20) == [0] * 4 + [1] * 12 + [0] * 4

    # with no mark the span stays open through SYNC_LOST
    state = [f.FLYWHEEL] * 8 + [f.LOST] * 12
    script = Script(20, phase_lock=phase_lock, state=state, lost={8})
    assert run(script, 20) == [0] * 4 + [1] * 16


def error_high_cycles(errors, level):
    """Cycles in which error_high is 1, from the average of Beam datapath, Fade flag: the
    error of cycle t is registered at its edge and joins the average at the next one, and
    reacq_hit_q compares the average of the cycle before."""
    average = [0, 0]
    for t in range(2, len(errors)):
        average.append(average[-1] + abs(errors[t - 2]) - (average[-1] >> 4))
    return [t for t in range(1, len(errors)) if average[t - 1] >= level << 2]


def test_high_lms_error_opens_a_span_from_tim_track():
    # at level 63 a strobe is large from magnitude 26 (4 m >= 63 + 31 + 7) and moderate from
    # 22 (4 m >= 63 + 15 + 7), so errors of 21 exercise the average alone. It reaches 252
    # while the errors last, error_high follows one cycle later and reacquire_i one more, and
    # the span stays open while the average stays above the level although the framer has no
    # grid to keep
    errors = [21] * 40
    high = error_high_cycles(errors, 63)
    script = Script(40, error=errors, state=f.SEARCH)
    assert run(script, 40, reacq_level=63) == [0] * (high[0] + 1) + [1] * (39 - high[0])

    # once the errors stop, the average decays through the level; error_high falls, the
    # grid is taken at the next edge and reacquire_i is 0 from the third cycle after the last
    # cycle of error_high
    errors = [21] * 40 + [0] * 60
    high = error_high_cycles(errors, 63)
    assert high == list(range(high[0], high[-1] + 1))
    script = Script(100, error=errors, state=f.SEARCH)
    expected = [0] * (high[0] + 1) + [1] * (high[-1] - high[0] + 2) + [0] * (97 - high[-1])
    assert run(script, 100, reacq_level=63) == expected

    # level 0, the reset value, turns the test off
    script = Script(22, error=[63] * 22, state=f.SEARCH)
    assert run(script, 22) == [0] * 22


def test_large_errors_open_a_span_before_the_average():
    # at level 34 a strobe is large from magnitude 14 (4 m >= 34 + 17 + 4). One error of 14
    # in every fourth cycle keeps the average at about 56, far under 136, and the sixth large
    # strobe within 32 opens the span: the error of cycle t is large in cycle t + 2, counted
    # in cycle t + 3, error_high is 1 in cycle t + 4 and reacquire_i in cycle t + 5
    errors = [14 if t >= 4 and t % 4 == 0 else 0 for t in range(60)]
    assert not error_high_cycles(errors, 34)
    sixth = [t for t, error in enumerate(errors) if error][5]
    script = Script(60, error=errors, state=f.SEARCH)
    assert run(script, 60, reacq_level=34) == [0] * (sixth + 5) + [1] * (55 - sixth)

    # magnitude 13 is not large, and five large strobes in a window are not enough
    errors = [13 if t >= 4 and t % 4 == 0 else 0 for t in range(60)]
    script = Script(60, error=errors, state=f.SEARCH)
    assert run(script, 60, reacq_level=34) == [0] * 60
    errors = [14 if t >= 4 and t % 7 == 0 else 0 for t in range(90)]
    script = Script(90, error=errors, state=f.SEARCH)
    assert run(script, 90, reacq_level=34) == [0] * 90


def test_dense_moderate_errors_open_a_span():
    # at level 34 a strobe is moderate from magnitude 12 (4 m >= 34 + 8 + 4) and large only
    # from 14. An error of 12 in every other cycle keeps the average at about 96, under the
    # 128 of the combined test, and the eighth moderate strobe within 16 opens the span with
    # the timing of the large count
    errors = [12 if t >= 4 and t % 2 == 0 else 0 for t in range(60)]
    assert not error_high_cycles(errors, 34)
    eighth = [t for t, error in enumerate(errors) if error][7]
    script = Script(60, error=errors, state=f.SEARCH)
    assert run(script, 60, reacq_level=34) == [0] * (eighth + 5) + [1] * (55 - eighth)

    # magnitude 11 is not moderate, and six moderate strobes in 16 are not enough
    errors = [11 if t >= 4 and t % 2 == 0 else 0 for t in range(60)]
    script = Script(60, error=errors, state=f.SEARCH)
    assert run(script, 60, reacq_level=34) == [0] * 60
    errors = [12 if t >= 4 and t % 3 == 0 else 0 for t in range(90)]
    script = Script(90, error=errors, state=f.SEARCH)
    assert run(script, 90, reacq_level=34) == [0] * 90


def test_realignment_waits_for_a_confirming_mark_with_reacq_confirm():
    # phase lock is lost in cycle 3 and back in cycle 5; the framer realigns with sync_found
    # in cycle 14 and finds the next mark in its window with no slip in cycle 24
    phase_lock = [1, 1, 1, 0, 0] + [1] * 25
    state = [f.FLYWHEEL] * 8 + [f.LOST] * 6 + [f.LOCKED] * 16
    script = Script(30, phase_lock=phase_lock, state=state, lost={8}, found={14, 24},
                    realign={14})
    assert run(script, 30, confirm=1) == [0] * 4 + [1] * 22 + [0] * 4

    # at the reset value the realignment ends the span
    script = Script(30, phase_lock=phase_lock, state=state, lost={8}, found={14, 24},
                    realign={14})
    assert run(script, 30) == [0] * 4 + [1] * 12 + [0] * 14


def test_slip_confirms_no_grid_with_reacq_confirm():
    # a mark taken in the window with a slip in cycle 10 leaves the span open, and the mark
    # of cycle 20 without a slip ends it
    phase_lock = [1, 1, 1, 0, 0] + [1] * 21
    script = Script(26, phase_lock=phase_lock, found={10, 20}, slip={10})
    assert run(script, 26, confirm=1) == [0] * 4 + [1] * 18 + [0] * 4
    script = Script(26, phase_lock=phase_lock, found={10, 20}, slip={10})
    assert run(script, 26) == [0] * 4 + [1] * 8 + [0] * 14

    # a framer in SYNC_SEARCH still has no grid to keep
    script = Script(16, phase_lock=phase_lock[:16], state=f.SEARCH)
    assert run(script, 16, confirm=1) == [0] * 4 + [1] * 3 + [0] * 9
