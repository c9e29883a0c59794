import numpy as np
import pytest

import afe_loop
import channel
from bittrue import detector, xtc
from bittrue.beam import Beam
from bittrue.common import clamp
from bittrue.core import Core
from bittrue.posteq import Posteq
from bittrue.regs import RESET, RegisterFile

LMS_OFF = (0x064, 0x0014_0400)
XTC_CTRL = 0x400
XTC_SKEW = 0x404


def window(beam):
    return 0x1000 * (beam + 1)


def tap_address(beam, neighbour, index):
    return window(beam) + 0x500 + 0x20 * neighbour + 4 * index


def skew_word(lower, upper):
    return (lower & 0x1F) | (upper & 0x1F) << 8


def adc_pairs(cycles, seed=3, scale=8.0, snr_db=30):
    params = channel.ChannelParams(bits=cycles // 2 + 100, seed=seed, snr_db=snr_db,
                                   frame_len=512, first_sync=300)
    pairs = channel.synthesize(params).samples.reshape(-1, 2)[:cycles]
    return [tuple(int(np.clip(np.round(v * scale), -128, 127)) & 255 for v in pair)
            for pair in pairs]


def run_core(cycles, writes, inputs, enabled=0xF, probe=None):
    """Every beam of nrc_rdc4 on the ADC pairs of inputs[beam] (a beam without one reads
    silence). Returns per beam the own strobe samples, the post-equalized samples and the
    canceller outputs, each as a list of values in order."""
    core = Core(4)
    seen = [([], [], []) for _ in range(4)]
    for t in range(cycles):
        adcs = [inputs[beam][t] if beam in inputs else (0, 0) for beam in range(4)]
        results = core.step(adcs, [1] * 4, writes.get(t, ()))
        for beam, result in enumerate(results):
            strobes, equalized, cancelled = seen[beam]
            if result.strobe is not None:
                strobes.append(result.strobe.sample)
            if result.eq is not None and result.eq.valid:
                equalized.append(result.eq.sample)
            if result.cancelled.valid:
                cancelled.append(result.cancelled.sample)
        if probe is not None:
            probe(t, core, results)
    return core, seen


def settings(first, extra=(), enabled=0xF):
    return afe_loop.idle_writes([LMS_OFF] + list(extra), first, ctrl=enabled << 8)


@pytest.mark.parametrize("neighbour, skew, index", [(1, -5, 2), (1, 3, 0), (0, -8, 4),
                                                     (0, 8, 1), (1, 0, 3)])
def test_reference_is_the_neighbour_at_the_own_strobe_with_the_skew(neighbour, skew, index):
    # beams 0 to 2 read the same track with the same loops, so the neighbour's signal at
    # beam 1's strobe n is beam 1's own strobe sample n
    writes = settings(1)
    writes[20] = [(tap_address(1, neighbour, index), 0x4000)]
    writes[30] = [(window(1) + XTC_CTRL, 0x0014_0401)]
    skews = [0, 0]
    skews[neighbour] = skew
    writes[40] = [(window(1) + XTC_SKEW, skew_word(*skews))]
    pairs = adc_pairs(2600)
    _, seen = run_core(2600, writes, {0: pairs, 1: pairs, 2: pairs})
    strobes, equalized, cancelled = seen[1]
    assert seen[0][0] == strobes and seen[2][0] == strobes
    assert xtc.MAIN_DELAY <= len(equalized) - len(cancelled) <= xtc.MAIN_DELAY + xtc.PIPE_DEPTH

    # z[t] = y[t] - r[t + centre - m + skew - 5], from the first output with a full line on
    offset = xtc.CENTRE - index + skew - 5
    checked = 0
    for t in range(60, len(cancelled)):
        expected = clamp(equalized[t] - strobes[t + offset], -128, 127)
        assert cancelled[t] == expected, f"output {t}"
        checked += 1
    assert checked > 1000
    assert sum(1 for t in range(60, len(cancelled)) if cancelled[t] != equalized[t]) > 500


def test_inactive_neighbour_gives_no_reference_and_no_contribution():
    # beam 2 stays disabled, beam 0 runs: only the lower reference is present
    writes = settings(1, enabled=0x3)
    writes[20] = [(tap_address(1, 1, 2), 0x4000)]
    writes[30] = [(window(1) + XTC_CTRL, 0x0014_0401)]
    pairs = adc_pairs(1600)
    present = []
    core, seen = run_core(1600, writes, {0: pairs, 1: pairs, 2: pairs},
                          probe=lambda t, core, results: present.append(
                              core.beams[1].canceller.out.present))
    _, equalized, cancelled = seen[1]
    assert cancelled and cancelled == equalized[:len(cancelled)]
    assert present[-1] == [1, 0]
    assert not any(p[1] for p in present)
    assert core.beams[1].canceller.coefficients()[1][2] == 0x4000

    # beam 1 of a build alone: no neighbour at all, and the lower taps unmapped on beam 0
    beam = Beam(RegisterFile(0, 4))
    assert beam.registers.write(tap_address(0, 0, 1), 0x1234) is None
    assert beam.registers.write(tap_address(0, 1, 1), 0x1234)[0] == "xtc_tap"


def test_external_error_moves_a_tap_against_the_canceller_error():
    # error_i carries level - z, so a positive value raises a tap with a positive input,
    # which is w -= 2^-mu e x with e = z - level
    unit = Posteq(external_error=True)
    cfg_lms = RegisterFile().lms()
    cfg_lms.mu_shift = 0
    cfg_lms.leak_shift = 0
    unit.step(flush=1, cfg=cfg_lms)
    unit.step(strobe=(100, 0), cfg=cfg_lms)
    for _ in range(10):
        unit.step(cfg=cfg_lms)
    before = list(unit.acc)
    changes = []
    for cycle in range(8):
        unit.step(cfg=cfg_lms, error=20 if cycle == 0 else None, tentative=1)
        changes.append([a - b for a, b in zip(unit.acc, before)])
    moved = [cycle for cycle, change in enumerate(changes) if any(change)]
    assert moved and moved[0] == 4
    assert changes[4][0] == (20 * 100) << 14
    assert all(change == 0 for change in changes[4][1:])
    # tentative decisions alone never move it
    assert len(unit.fifo) == 0


def lms_run(canceller, cycles=6000):
    beam = Beam(RegisterFile(0, 4 if canceller else 1))

    # gain and offset loops off, because nothing closes them around these ADC samples, and an
    # unlocked gain loop would keep the LMS from adapting at all
    fe_ctrl = RESET[0x020] & ~0x3
    writes = afe_loop.idle_writes([(0x064, 0x0014_0601), (0x020, fe_ctrl)], 1, ctrl=0x100)
    pairs = adc_pairs(cycles, seed=11, snr_db=24)
    for t in range(cycles):
        beam.step(pairs[t], writes=writes.get(t, ()))
    return np.array(beam.posteq.coefficients(), dtype=float)


def test_post_equalizer_descends_the_canceller_error_as_in_rdc1():
    # with subtraction off z equals y, so the taps must follow the same course as those of
    # nrc_rdc1 and only lag it; a wrong sign would run them the other way
    start = np.array([0x4000 if k == 5 else 0 for k in range(11)], dtype=float)
    single = lms_run(False) - start
    cancelled = lms_run(True) - start
    assert np.linalg.norm(single) > 200
    assert np.dot(single, cancelled) / (np.linalg.norm(single) * np.linalg.norm(cancelled)) > 0.95
    assert np.linalg.norm(cancelled - single) < 0.3 * np.linalg.norm(single)


def strobes_to_bits(built_beams):
    """Strobe count between the sample of a bit on the post-equalizer output and the bit
    leaving the detector, for every bit of a run."""
    beam = Beam(RegisterFile(0, built_beams))
    out_cycles = []
    step = beam.detector.step

    def recording(t, *args, **kwargs):
        bit, tentative = step(t, *args, **kwargs)
        if bit is not None:
            out_cycles.append(t)
        return bit, tentative

    beam.detector.step = recording
    writes = afe_loop.idle_writes([], 1, ctrl=0x100)
    pairs = adc_pairs(1500, seed=5)
    equalized = []
    for t in range(1500):
        result = beam.step(pairs[t], writes=writes.get(t, ()))
        if result.eq is not None and result.eq.valid:
            equalized.append(t)
    # bit k leaves two cycles after the strobe (rdc1) or tick (rdc4) of sample k + L
    tick = 1 if built_beams == 4 else 0
    latencies = set()
    for k, cycle in enumerate(out_cycles):
        latencies.add(equalized.index(cycle - 2 - tick) - k)
    return latencies, len(out_cycles)


def test_detection_latency_is_82_strobes_with_the_canceller_and_64_without():
    assert strobes_to_bits(4)[0] == {detector.DETECT_LATENCY + xtc.MAIN_DELAY + xtc.PIPE_DEPTH}
    assert strobes_to_bits(4)[0] == {82}
    latencies, count = strobes_to_bits(1)
    assert latencies == {64} and count > 500
    assert Core(4).detect_latency == 82 and Core(1).detect_latency == 64
    assert (Core(4).build_word() >> 8) & 0xFF == 82


def test_neighbour_swap_clears_its_taps_until_its_settling_ends():
    writes = settings(1, extra=[(0x050, 0x0040_0018)])
    writes[20] = [(tap_address(1, 0, 1), 0x0123)]
    writes[22] = [(tap_address(1, 1, 3), 0x0456)]
    writes[24] = [(tap_address(1, 1, 0), 0x0789)]
    writes[600] = [(window(2) + 0x014, 0x0801)]
    trace = []

    def probe(t, core, results):
        path = core.beams[1].canceller
        trace.append((path.out.coef, path.out.clear, results[2].peq.settle))

    pairs = adc_pairs(1200)
    run_core(1200, writes, {0: pairs, 1: pairs, 2: pairs}, probe=probe)
    assert trace[500][0][1][3] == 0x0456 and trace[500][0][1][0] == 0x0789
    settle = [t for t, entry in enumerate(trace) if entry[2]]
    assert settle and settle[-1] - settle[0] + 1 == 0x40 and settle[0] > 600
    cleared = [t for t, entry in enumerate(trace) if entry[1][1]]

    # the settling hold crosses two registers, and the taps are zero from the cycle after
    assert cleared == [t + 2 for t in settle]
    assert trace[cleared[0]][0][1][3] == 0x0456
    assert all(trace[t][0][1] == [0] * xtc.TAPS for t in range(cleared[0] + 1, len(trace)))
    assert all(trace[t][0][0][1] == 0x0123 for t in range(30, len(trace)))
    assert not any(entry[1][0] for entry in trace)


def test_tap_write_merges_its_strobes_with_the_current_tap():
    writes = settings(1)
    writes[20] = [(tap_address(1, 1, 4), 0x0000_1234)]
    writes[30] = [(tap_address(1, 1, 4), 0x0000_AB00, 0x2)]
    core, _ = run_core(40, writes, {})
    assert core.beams[1].canceller.coefficients()[1][4] == xtc.signed(0xAB34, 16)


def calibration(abort_at=None, cycles=400):
    core = Core(4)
    writes = {3: [(window(b) + XTC_CTRL, 0x0014_0400) for b in range(4)]}
    # a sweep-only run of no beam ends after its beam scan
    writes[10] = [(0x100, 0x0000_0009)]
    writes[12] = [(window(2) + XTC_CTRL, 0x0014_0403)]
    if abort_at is not None:
        writes[abort_at] = [(0x100, 0x0000_0002)]
    trace = []
    for t in range(cycles):
        owned = core.calseq.outputs(core.cal_inputs())
        core.step([(0, 0)] * 4, [1] * 4, writes.get(t, ()))
        trace.append((owned.busy, [b.registers.xtc().subtract for b in core.beams],
                      [b.registers.xtc().adapt for b in core.beams]))
    return core, trace


def test_sequencer_owns_and_then_sets_every_canceller():
    _, trace = calibration()
    busy = [t for t, entry in enumerate(trace) if entry[0]]
    assert busy and busy[0] <= 12 and trace[12][0]
    end = busy[-1]

    # the write while busy is refused, so every register stays clear until the edge at which
    # busy falls sets them
    assert all(entry[1] == [0] * 4 and entry[2] == [0] * 4 for entry in trace[4:end])
    assert all(entry[1] == [1] * 4 and entry[2] == [1] * 4 for entry in trace[end:])


def test_aborted_run_leaves_the_cancellers_off():
    _, trace = calibration(abort_at=11)
    assert any(entry[0] for entry in trace)
    assert all(entry[1] == [0] * 4 and entry[2] == [0] * 4 for entry in trace[4:])


def test_rdc1_has_no_canceller():
    registers = RegisterFile(0, 1)
    assert registers.xtc() is None
    assert registers.write(0x1400, 0x3) is None and registers.write(0x1500, 0x4000) is None
    assert Beam(registers).canceller is None


# the channel model's skew counts how much later the beam picks up a neighbour than the
# neighbour reads it, the opposite sense of the skew field
TRACK_SKEWS = [[0.0, 2.3], [-2.6, 1.4], [-0.3, -1.2], [2.2, 0.0]]


def skew_field(channel_skew):
    return -round(channel_skew)


def crosstalk_run(subtract, bits=26500, xtalk_db=-22, snr_db=30, skews=TRACK_SKEWS):
    """All four beams in closed loop on adjacent tracks, cancellers adapting from zero taps.
    Returns the taps of every beam at 2,000-bit marks and the canceller errors of the last
    4,000 bits of the inner beams."""
    params = channel.ChannelParams(bits=bits, seed=21, snr_db=snr_db, frame_len=512,
                                   first_sync=300, tracks=4, xtalk_db=xtalk_db,
                                   xtalk_skew=skews,
                                   track_rates=[0.0005, 0.0, -0.0003, 0.0002, 0.0004, -0.0005])
    cases = channel.synthesize_tracks(params)
    writes = afe_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1, ctrl=0xF00)
    for beam in range(4):
        lower, upper = (skew_field(skew) for skew in skews[beam])
        writes.setdefault(30 + beam, []).append((window(beam) + XTC_SKEW, skew_word(lower, upper)))
        ctrl = 0x0014_0402 | subtract
        writes.setdefault(40 + beam, []).append((window(beam) + XTC_CTRL, ctrl))
        for t, items in afe_loop.preeq_writes(params, 60 + 40 * beam, beam).items():
            writes.setdefault(t, []).extend(items)
    core = Core(4)
    codes = [(128, 0)] * 4
    pairs = [case.samples.reshape(-1, 2) for case in cases]
    cycles = min(len(p) for p in pairs)
    taps = {}
    errors = {1: [], 2: []}
    for t in range(cycles):
        adcs = []
        for beam in range(4):
            gain, offset = codes[beam]
            scale = 10 ** ((gain - 128) * 26 / 256 / 20)
            signed_offset = offset - 256 if offset > 127 else offset
            adcs.append(tuple(int(np.clip(np.round(v * scale + 0.5 * signed_offset), -128, 127))
                              & 255 for v in pairs[beam][t]))
        results = core.step(adcs, [1] * 4, writes.get(t, ()))
        codes = [(result.gain_code, result.offset_code) for result in results]
        if t % 4000 == 0:
            taps[t // 2] = [np.array(b.canceller.coefficients()) / 2 ** 14 for b in core.beams]
        if t >= cycles - 8000:
            for beam in errors:
                out = core.beams[beam].canceller.out
                if out.error_valid:
                    errors[beam].append(out.error)
    return taps, errors


@pytest.mark.long
def test_crosstalk_is_cancelled_from_zero_taps():
    taps, errors = crosstalk_run(1)
    _, uncancelled = crosstalk_run(0)
    last = max(taps)
    earlier = last - 4000

    # the taps of every present neighbour peak next to the centre, and those of the inner
    # beams hold still after 20,000 bits. The outer beams keep the noise of the track outside
    # the band, which no beam reads.
    assert earlier >= 20000
    for beam in range(4):
        for neighbour in range(2):
            if not 0 <= beam - 1 + 2 * neighbour < 4:
                assert not taps[last][beam][neighbour].any()
                continue
            final = taps[last][beam][neighbour]
            assert abs(int(np.argmax(final)) - xtc.CENTRE) <= 1, (beam, neighbour, final)
            assert final.max() > 0.02
            drift = np.linalg.norm(final - taps[earlier][beam][neighbour])
            if beam in (1, 2):
                assert drift < 0.25 * np.linalg.norm(final), (beam, neighbour)

    # and the inner beams' error power falls against the same run without subtraction
    for beam in (1, 2):
        with_canceller = np.mean(np.square(errors[beam]))
        without = np.mean(np.square(uncancelled[beam]))
        assert with_canceller < 0.9 * without, (beam, with_canceller, without)


def test_tap_read_checker_follows_the_model(tmp_path):
    import replay
    import xtc_taps
    cycles = 600
    writes = settings(1)
    writes[40] = [(tap_address(1, 1, 2), 0x0123), (tap_address(2, 0, 4), 0xFEDC)]
    writes[50] = [(tap_address(1, 1, 2), 0x5500, 0x2)]
    pairs = adc_pairs(cycles)
    shift = replay.RESET_ROWS
    with open(tmp_path / "regs.trace", "w") as handle:
        for t in sorted(writes):
            for address, data, *strobes in writes[t]:
                handle.write(f"{t + shift} {address:x} {data:x} {strobes[0] if strobes else 15:x}\n")
    handles = [open(tmp_path / f"adc{beam}.trace", "w") for beam in range(4)]
    for beam, handle in enumerate(handles):
        for cycle in range(shift):
            handle.write(f"{cycle} 0 0 128 0 8 0\n")
    reads = []

    def probe(t, core, results):
        for beam, handle in enumerate(handles):
            lane0, lane1 = (xtc.signed(v, 8) for v in (pairs[t] if beam < 3 else (0, 0)))
            result = results[beam]
            handle.write(f"{t + shift} {lane0} {lane1} {result.gain_code} "
                         f"{xtc.signed(result.offset_code, 8)} {result.cutoff_code} "
                         f"{result.defect}\n")
        if t in (45, 60, 300):
            coef = core.beams[1].canceller.out.coef
            reads.append(f"{t + shift} 1 1 2 {coef[1][2] & 0xFFFF:04x}")
            coef = core.beams[2].canceller.out.coef
            reads.append(f"{t + shift} 2 0 4 {coef[0][4] & 0xFFFF:04x}")

    run_core(cycles, writes, {0: pairs, 1: pairs, 2: pairs}, probe=probe)
    for handle in handles:
        handle.close()
    assert reads[-2:] == [f"{302} 1 1 2 5523", f"{302} 2 0 4 fedc"]
    (tmp_path / "taps.trace").write_text("\n".join(reads) + "\n")
    arguments = (tmp_path / "regs.trace", str(tmp_path / "adc{beam}.trace"), None,
                 tmp_path / "taps.trace", 4)
    assert xtc_taps.check(*arguments) == ([], 6)

    reads[-1] = f"{302} 2 0 4 fedd"
    (tmp_path / "taps.trace").write_text("\n".join(reads) + "\n")
    failures, _ = xtc_taps.check(*arguments)
    assert failures == ["cycle 302: beam 2 XTC_TAP[0][4] reads fedd, model fedc"]

    (tmp_path / "taps.trace").write_text("")
    assert xtc_taps.check(*arguments)[0] == ["no tap read was logged"]


def test_reference_alignment_at_8x():
    # the mode takes effect with a swap, whose settling hold of beam 2 would clear the taps
    # that beam 1 holds for it, so the taps are written after it
    writes = afe_loop.idle_writes([LMS_OFF], 1, ctrl=0xF01)
    for beam in range(3):
        writes[10 + beam] = [(window(beam) + 0x014, 0x0801)]
    writes[300] = [(tap_address(1, 1, 1), 0x4000)]
    writes[310] = [(window(1) + XTC_CTRL, 0x0014_0401)]
    writes[320] = [(window(1) + XTC_SKEW, skew_word(0, -4))]
    params = channel.ChannelParams(bits=1400, seed=3, snr_db=30, frame_len=512, first_sync=300,
                                   osr=8)
    pairs = [tuple(int(np.clip(np.round(v * 8), -128, 127)) & 255 for v in pair)
             for pair in channel.synthesize(params).samples.reshape(-1, 2)[:5000]]
    _, seen = run_core(5000, writes, {0: pairs, 1: pairs, 2: pairs})
    strobes, equalized, cancelled = seen[1]
    assert 4 * len(strobes) == pytest.approx(5000, rel=0.03)
    offset = xtc.CENTRE - 1 - 4 - 5
    for t in range(150, len(cancelled)):
        assert cancelled[t] == clamp(equalized[t] - strobes[t + offset], -128, 127), f"output {t}"
    assert sum(1 for t in range(150, len(cancelled)) if cancelled[t] != equalized[t]) > 500
