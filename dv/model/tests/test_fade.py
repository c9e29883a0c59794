from bittrue.beam import FadeFlag
from bittrue.detector import SovaCfg

CFG = SovaCfg()


def run(flag, cycles, gain, error=8, locked=1, unreliable=0, clear=0, cfg=CFG):
    return [flag.step(clear, cfg, gain, error, locked, unreliable) for _ in range(cycles)]


def settled_flag(gain=100):
    # the average of a steady magnitude of 8 passes the default level of 7 LSB (448) after
    # about 130 strobes and settles at 512
    flag = FadeFlag()
    run(flag, 4, gain, locked=0)
    run(flag, 400, gain)
    assert flag.base_valid and flag.base >> 12 == gain
    assert flag.level_hit and flag.average > 448
    return flag


def test_reset_values_of_the_settings():
    assert (CFG.fade_rise, CFG.fade_level) == (10, 28)


def test_baseline_loads_at_lock_from_the_registered_gain():
    flag = FadeFlag()
    run(flag, 3, 90, locked=0)
    assert not flag.base_valid
    flag.step(0, CFG, 95, 8, 1, 0)
    assert flag.base_valid and flag.base == 90 << 12


def test_rise_of_the_gain_sets_the_flag_three_cycles_later():
    flag = settled_flag()

    # nine codes above the baseline are not enough
    assert run(flag, 20, 109) == [0] * 20

    # ten codes: gain_q, then the compare register, then fade_o
    flag = settled_flag()
    assert run(flag, 5, 110) == [0, 0, 0, 1, 1]


def test_flag_needs_the_error_level():
    flag = settled_flag()

    # a magnitude of 5 brings the average from 512 under the entry level of 392 (seven
    # eighths of 7 LSB) after about 110 strobes, so the gain rise alone does not set the flag
    run(flag, 200, 100, error=5)
    assert not flag.level_hit and flag.entry_level == 28 * 14
    assert run(flag, 10, 120, error=5) == [0] * 10

    # a magnitude of 6 settles at 384 and a magnitude of 7 passes 392
    run(flag, 400, 100, error=6)
    assert not flag.level_hit
    run(flag, 200, 100, error=7)
    assert flag.level_hit


def test_baseline_stands_still_while_flagged_and_unreliable():
    flag = settled_flag()
    run(flag, 4, 130)
    assert flag.value
    base = flag.base
    run(flag, 200, 130)
    assert flag.base == base

    # back to the old level: the flag falls three cycles after the gain
    assert run(flag, 4, 100) == [1, 1, 1, 0]

    # an unreliable span holds the baseline too
    base = flag.base
    run(flag, 50, 105, unreliable=1)
    assert flag.base == base


def test_baseline_follows_slowly_outside_a_fade():
    flag = settled_flag()
    run(flag, 4096, 105)

    # 4,096 strobes at five codes up move the baseline by 1 - 1/e of the step
    assert 102 <= flag.base >> 12 <= 104


def test_lock_loss_restarts_the_average_outside_a_fade():
    flag = settled_flag()
    run(flag, 4, 105)
    assert not flag.value and flag.level_hit

    # the average is cleared at the first edge out of lock and climbs back from zero
    run(flag, 2, 130, locked=0)
    assert flag.average == 0
    assert run(flag, 80, 130) == [0] * 80
    assert not flag.level_hit


def test_lock_loss_inside_a_fade_holds_the_average():
    flag = settled_flag()
    run(flag, 4, 130)
    assert flag.value
    average = flag.average

    # the gain loop leaves lock on the faded signal: the average and the flag stay
    assert run(flag, 50, 130, error=40, locked=0) == [1] * 50
    assert flag.average == average
    assert run(flag, 10, 130) == [1] * 10


def test_flag_falls_below_three_quarters_of_the_level():
    flag = settled_flag()
    run(flag, 4, 130)
    assert flag.value and flag.exit_level == 28 * 12

    # a magnitude of 6 takes the average from 512 to 447, above the exit level of 336, and
    # the flag stays
    assert run(flag, 400, 130, error=6) == [1] * 400
    assert flag.average == 447

    # a magnitude of 4 settles at 319, and the flag falls once the average passes 336
    out = run(flag, 400, 130, error=4)
    assert out[0] == 1 and out[-1] == 0
    assert out == sorted(out, reverse=True)

    # once it is low the entry level of 392 applies again, and a magnitude of 6 from below
    # stops at 384
    assert run(flag, 400, 130, error=6) == [0] * 400
    assert flag.average == 384


def test_unreliable_span_holds_the_average():
    flag = settled_flag()
    run(flag, 4, 130)
    average = flag.average

    # out of lock inside a reacquisition span: average held, so the flag stays up
    assert run(flag, 50, 130, error=40, locked=0, unreliable=1) == [1] * 50
    assert flag.average == average


def test_level_zero_turns_the_flag_off():
    off = SovaCfg(fade_level=0)
    flag = FadeFlag()
    run(flag, 4, 100, locked=0, cfg=off)
    run(flag, 400, 100, error=63, cfg=off)
    assert run(flag, 10, 200, error=63, cfg=off) == [0] * 10


def test_baseline_after_a_clear_that_finds_every_loop_locked():
    # with every front-end loop and the timing loop disabled, locked is 1 in the first cycle
    # after a clear, and the baseline must still take the gain code
    flag = settled_flag(gain=100)
    flag.step(1, CFG, 120, 8, 1, 0)
    flag.step(0, CFG, 120, 8, 1, 0)
    assert flag.base_valid and flag.base == 120 << 12
    assert run(flag, 400, 120) == [0] * 400


def test_clear_drops_the_flag_and_the_baseline():
    flag = settled_flag()
    run(flag, 4, 130)
    assert flag.step(1, CFG, 130, 8, 1, 0) == 1
    assert flag.step(0, CFG, 130, 8, 0, 0) == 0
    assert not flag.base_valid and flag.average == 0


def run_error_high(flag, errors, level, locked=1, unreliable=0):
    """error_high of each cycle, taken before the edge as the reacquisition flag takes it."""
    out = []
    for error in errors:
        out.append(flag.error_high)
        flag.step(0, CFG, 100, error, locked, unreliable, reacq_level=level)
    return out


def test_error_high_average_and_level():
    # magnitude 63 from cycle 0 joins the average one edge later: 63, 123, 179, 231, 280, 326,
    # 369, 409, so the level of 63 (252) is passed by the average of cycle 6 and error_high is
    # 1 in cycle 7
    flag = FadeFlag()
    assert run_error_high(flag, [70] * 9, 63) == [0] * 7 + [1] * 2
    assert flag.reacq_average == 409

    # the average settles at 16 times the magnitude, inside its 10 bits
    run_error_high(flag, [-80] * 300, 63)
    assert flag.reacq_average == 1008

    # magnitude 8 settles at exactly 128: level 32 is reached and level 33 is not
    flag = FadeFlag()
    assert run_error_high(flag, [8] * 300, 32)[-1] == 1
    assert flag.reacq_average == 128
    flag = FadeFlag()
    assert run_error_high(flag, [8] * 300, 33) == [0] * 300


def test_error_high_level_zero_turns_the_test_off():
    flag = FadeFlag()
    assert run_error_high(flag, [63] * 300, 0) == [0] * 300
    assert flag.reacq_average == 1008


def run_error_defect(flag, errors, level, defect):
    out = []
    for error in errors:
        out.append(flag.error_high)
        flag.step(0, CFG, 100, error, 1, defect, reacq_level=level, defect=defect)
    return out


def test_error_high_average_restarts_in_a_defect_and_out_of_lock():
    for locked, defect in ((0, 0), (1, 1), (0, 1)):
        flag = FadeFlag()
        run_error_high(flag, [63] * 20, 20)
        assert flag.error_high

        # cleared at the first such edge, so error_high falls one cycle later
        out = []
        for _ in range(3):
            out.append(flag.error_high)
            flag.step(0, CFG, 100, 63, locked, defect, reacq_level=20, defect=defect)
        assert out == [1, 1, 0]
        assert flag.reacq_average == 0

        # restarted from zero: 63 after the first edge back, one cycle after the error
        run_error_high(flag, [63], 20)
        assert flag.reacq_average == 63

    # no error on the port leaves the average as it is
    flag = FadeFlag()
    run_error_high(flag, [8] * 10, 20)
    average = flag.reacq_average
    run_error_high(flag, [None] * 2, 20)
    assert flag.reacq_average == average + 8 - (average >> 4)
    run_error_high(flag, [None] * 5, 20)
    assert flag.reacq_average == average + 8 - (average >> 4)


def test_error_high_average_runs_through_a_span():
    flag = FadeFlag()
    run_error_high(flag, [63] * 20, 20)
    average = flag.reacq_average

    # an open span without a defect leaves the average running, so error_high stays up while
    # the errors stay high and falls only once they have left the average
    assert run_error_high(flag, [63] * 20, 20, unreliable=1) == [1] * 20
    assert flag.reacq_average > average
    out = run_error_high(flag, [0] * 80, 20, unreliable=1)
    assert out[0] == 1 and out[-1] == 0
    assert out == sorted(out, reverse=True)
    assert flag.reacq_average < 20 << 2


def test_clear_drops_the_error_average():
    flag = FadeFlag()
    run_error_high(flag, [63] * 20, 20)
    flag.step(1, CFG, 100, 63, 1, 0, reacq_level=20)
    assert flag.reacq_average == 0 and flag.error_high == 0


def run_phase(flag, errors, level=34, locked=1, defect=0):
    """error_high of each cycle with phase_error_o given per cycle (None when not valid) and no
    LMS error."""
    out = []
    for error in errors:
        out.append(flag.error_high)
        flag.step(0, CFG, 100, None, locked, defect, reacq_level=level, defect=defect,
                  phase_error=error)
    return out


def alternating(magnitude, cycles):
    """Phase errors of +-magnitude in turn, in 12-bit two's complement as on the port."""
    return [magnitude if k % 2 == 0 else 4096 - magnitude for k in range(cycles)]


def test_phase_test_waits_for_a_quiet_loop():
    # the mean magnitude restarts from half a bit (1,024 << 6). Errors of +-100 take it down
    # by 1/64 of its distance from 6,400 per crossing, under the quiet level of 16,384 after
    # 114 crossings, so a run of 600 opens the span only after such a lead-in
    flag = FadeFlag()
    assert flag.phase_noise == 65536
    assert run_phase(flag, [600] * 20) == [0] * 20
    flag = FadeFlag()
    run_phase(flag, alternating(100, 200))
    assert flag.phase_noise < 16384 and abs(flag.phase_average) < 200
    out = run_phase(flag, [600] * 10)
    assert out[:3] == [0] * 3 and out[-1] == 1
    assert out == sorted(out)


def test_phase_average_opens_the_span_at_a_quarter_bit():
    # from an average of 0, 600 in every cycle is registered at the first edge and averaged
    # from the second: 600, 900, 1050, so the limit of 1,024 is passed after the fourth edge
    # and error_high is 1 from cycle 5
    flag = FadeFlag()
    run_phase(flag, alternating(100, 200))
    run_phase(flag, [0] * 30)
    assert flag.phase_average == 0
    assert run_phase(flag, [600] * 7) == [0] * 5 + [1] * 2

    # the same below zero
    flag = FadeFlag()
    run_phase(flag, alternating(100, 200) + [0] * 30)
    assert run_phase(flag, [4096 - 600] * 7) == [0] * 5 + [1] * 2

    # 480 settles at 960 and never reaches the limit
    flag = FadeFlag()
    run_phase(flag, alternating(100, 200))
    assert run_phase(flag, [480] * 60) == [0] * 60
    assert flag.phase_average == 960


def test_phase_average_ignores_alternating_errors():
    # +-800 alternating settles near +-533, far from the limit
    flag = FadeFlag()
    run_phase(flag, alternating(100, 200))
    assert run_phase(flag, alternating(800, 20)) == [0] * 20


def test_phase_test_off_while_the_phase_error_is_spread():
    # errors of +-300 hold the mean magnitude where (m >> 6) is 300, from 19,200 to 19,263 and
    # over the quiet level of 16,384, so a trend to 900 opens no span. At +-200 it settles at
    # 12,800 to 12,863 and the same trend opens one.
    flag = FadeFlag()
    run_phase(flag, alternating(300, 600))
    assert 19200 <= flag.phase_noise < 19264
    assert run_phase(flag, [900] * 6) == [0] * 6
    flag = FadeFlag()
    run_phase(flag, alternating(200, 600))
    assert 12800 <= flag.phase_noise < 12864
    assert run_phase(flag, [900] * 6)[-1] == 1


def test_phase_average_level_zero_turns_the_test_off():
    flag = FadeFlag()
    run_phase(flag, alternating(100, 200), level=0)
    assert run_phase(flag, [900] * 40, level=0) == [0] * 40
    assert flag.phase_average == 1800


def test_phase_average_restarts_in_a_defect_and_out_of_lock():
    for locked, defect in ((0, 0), (1, 1)):
        flag = FadeFlag()
        run_phase(flag, alternating(100, 200))
        run_phase(flag, [900] * 6)
        assert flag.error_high
        out = run_phase(flag, [900] * 2, locked=locked, defect=defect)
        assert out == [1, 1]
        assert flag.phase_average == 0 and flag.phase_noise == 65536
        assert run_phase(flag, [900] * 10) == [0] * 10

    # a cycle without a crossing leaves both averages as they are
    flag = FadeFlag()
    run_phase(flag, [300] * 10)
    average, noise = flag.phase_average, flag.phase_noise
    run_phase(flag, [None] * 5)
    assert flag.phase_average == average + 300 - (average >> 1)
    assert flag.phase_noise == noise + 300 - (noise >> 6)
