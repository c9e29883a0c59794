import numpy as np
import pytest

import afe_loop as closed_loop
import channel
import compare
import replay
from bittrue.beam import Beam
from bittrue.core import Core
from bittrue.regs import RegisterFile

BEAMS = (1, 3)


@pytest.fixture(scope="module")
def traces(tmp_path_factory):
    """Two beams of a four-beam build in closed loop on channels of their own, with one regs
    trace that holds the writes of both windows."""
    folder = tmp_path_factory.mktemp("traces4")
    writes = closed_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1, ctrl=0xF00)
    writes.update({4: [(0x064, 0)], 5: [(0x040, 0x0004_0003)]})
    cases = {}
    for number, beam in enumerate(BEAMS):
        params = channel.ChannelParams(bits=2200, seed=8 + beam, snr_db=26, frame_len=512,
                                       first_sync=300)
        cases[beam] = channel.synthesize(params)
        for t, items in closed_loop.preeq_writes(params, 6 + 40 * number, beam, 7 + beam).items():
            writes.setdefault(t, []).extend(items)

    # a partial write of a field that no loop reads while running
    writes.setdefault(200, []).append((0x2010, 0x0000_1234, 0x2))

    shift = replay.RESET_ROWS
    with open(folder / "regs.trace", "w") as handle:
        for t in sorted(writes):
            for address, data, *strobes in writes[t]:
                handle.write(f"{t + shift} {address:x} {data:x} {strobes[0] if strobes else 15:x}\n")
    beats = {}
    for beam in BEAMS:
        rows, beats[beam], _ = closed_loop.run(cases[beam], writes,
                                               registers=RegisterFile(beam, 4))
        with open(folder / f"adc{beam}.trace", "w") as handle:
            for cycle in range(shift):
                handle.write(f"{cycle} 0 0 128 0 8 0\n")
            for row in rows:
                handle.write(" ".join(str(v) for v in (row[0] + shift,) + tuple(row[1:])) + "\n")
        replay.write_beats(folder / f"beats{beam}.trace", beats[beam])
    return folder, cases, beats


def run_compare(folder, monkeypatch, beats="beats{beam}.trace", adc="adc{beam}.trace",
                beams=BEAMS):
    import sys
    argv = ["compare.py", "--beams", "4", "--regs", str(folder / "regs.trace"),
            "--adc", str(folder / adc), "--beats", str(folder / beats)]
    for beam in beams:
        argv += ["--beam", str(beam)]
    monkeypatch.setattr(sys, "argv", argv)
    return compare.main()


def test_each_beam_streams_its_own_channel(traces):
    _, cases, beats = traces
    for beam in BEAMS:
        assert len(beats[beam]) >= 64
        first = beats[beam][0]
        start = cases[beam].syncs[0]
        assert [(first.data >> i) & 1 for i in range(16)] == cases[beam].bits[start:start + 16].tolist()


def test_every_beam_passes(traces, monkeypatch, capsys):
    folder, _, _ = traces
    assert run_compare(folder, monkeypatch) == 0
    out = capsys.readouterr().out
    assert "beam 1: COMPARE PASSED" in out
    assert "beam 3: COMPARE PASSED" in out
    assert "COMPARE PASSED: beams 1, 3" in out


def test_cutoff_of_each_window_reaches_its_own_beam(traces):
    folder, _, _ = traces
    for beam in BEAMS:
        last = (folder / f"adc{beam}.trace").read_text().splitlines()[-1].split()
        assert int(last[5]) == 7 + beam


def test_beats_of_another_beam_are_reported(traces, monkeypatch, capsys):
    folder, _, _ = traces
    (folder / "crossed1.trace").write_text((folder / "beats3.trace").read_text())
    (folder / "crossed3.trace").write_text((folder / "beats3.trace").read_text())
    assert run_compare(folder, monkeypatch, beats="crossed{beam}.trace") == 1
    out = capsys.readouterr().out
    assert "beam 1: stream: beat " in out
    assert "beam 3: COMPARE PASSED" in out
    assert "COMPARE FAILED: beams 1" in out


def test_several_beams_need_a_beam_in_every_path(traces, monkeypatch, capsys):
    folder, _, _ = traces
    assert run_compare(folder, monkeypatch, adc="adc1.trace") == 2
    assert "need '{beam}' in every trace path" in capsys.readouterr().out


def test_unbuilt_beam_fails_to_run(traces, monkeypatch, capsys):
    folder, _, _ = traces
    assert run_compare(folder, monkeypatch, beams=(1, 4)) == 2
    assert "COMPARE FAILED: cannot run: beam 4 is not built" in capsys.readouterr().out


def test_wide_strobes_fail_to_run(tmp_path):
    (tmp_path / "regs.trace").write_text("5 0020 00000000 1f\n")
    with pytest.raises(replay.TraceError, match="wider than four bytes"):
        replay.read_regs(tmp_path / "regs.trace")


def test_run_without_stream_passes_only_with_no_beat(traces, tmp_path):
    folder, _, _ = traces
    (tmp_path / "none.trace").write_text("")
    failures, _, _ = compare.run(folder / "regs.trace", folder / "adc1.trace",
                                 tmp_path / "none.trace", beam=1, built_beams=4, no_stream=True)
    assert failures and "declared without a stream" in failures[-1]


def test_partial_shadow_write_keeps_the_other_byte():
    beam = Beam(RegisterFile(0, 4))
    beam.step((0, 0), writes=[(0x1100, 0x0000_0300, 0x2)])
    beam.step((0, 0))
    assert beam.preeq.banks[1 - beam.preeq.bank][0] == -256
    beam.step((0, 0), writes=[(0x1104, 0x0000_0055, 0x1)])
    beam.step((0, 0))
    assert beam.preeq.banks[1 - beam.preeq.bank][1] == 0x55


def calibrated_run(cycles, writes):
    """One beam of a core on a clean channel behind a plain VGA, with the sequencer's
    status read every cycle."""
    params = channel.ChannelParams(bits=cycles // 2 + 200, seed=5, snr_db=26, frame_len=512,
                                   first_sync=300)
    samples = channel.synthesize(params).samples.reshape(-1, 2)
    core = Core(1)
    gain, offset = 128, 0
    trace = []
    for t in range(cycles):
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        signed_offset = offset - 256 if offset > 127 else offset
        adc = [int(np.clip(np.round(v * scale + 0.5 * signed_offset), -128, 127)) & 255
               for v in samples[t]]
        owned = core.calseq.outputs(core.cal_inputs())
        result = core.step([tuple(adc)], [1], writes.get(t, ()))[0]
        gain, offset = result.gain_code, result.offset_code
        trace.append((owned.step, owned.loop_enable[0].offset, owned.beam_enable[0], offset,
                      result.status))
    return core, trace


def test_acquisition_holds_the_offset_loop_until_the_gain_step_ends():
    writes = closed_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1)
    writes[10] = [(0x0020, 0x1860_8221), (0x0114, 0x0000_0010)]
    writes[12] = [(0x0100, 0x0000_0105)]
    core, trace = calibrated_run(1400, writes)

    # start taken in cycle 13, busy and the flush from 14
    steps = [entry[0] for entry in trace]
    assert steps[13] == 0 and steps[14:18] == [1] * 4
    assert [entry[2] for entry in trace[13:20]] == [1, 0, 0, 0, 0, 1, 1]

    # the register disables the offset loop, the sequencer enables it from step 2 on
    second = steps.index(2)
    assert all(entry[1] == 0 for entry in trace[11:second])
    assert all(entry[1] == 1 for entry in trace[second:] if entry[0] >= 2)
    assert all(entry[3] == 0 for entry in trace[11:second])
    gain_locked = next(t for t in range(18, len(trace)) if trace[t][4]["gain_lock"])
    assert second == gain_locked + 1
    assert any(entry[3] != 0 for entry in trace[second:])
    assert 4 in steps and 5 in steps


def test_calibration_registers_follow_the_strobes():
    core = Core(4)
    core.write(0x108, 0x1234_5678, 0x3)
    core.write(0x0800 + 0x100 * 2 + 4 * 5, 0x0000_02AB, 0x2)
    core.write(0x0800 + 0x100 * 2 + 0x90, 0x0000_000E, 0x1)
    assert core.cal_config().tmo_gain == 0x5678 and core.cal_config().tmo_offset == 0x80
    assert core.presets[2][0][5] == 0x200 and core.presets[2][1] == 14
    core.write(0x140, 0x0000_0731, 0xF)
    assert core.qm_start == 1 and core.registers[0x140] == 0x0000_0730
    core.write(0x100, 0x0000_0F0D, 0xF, busy=1)
    assert (core.start, core.abort, core.registers[0x100]) == (0, 0, 0)
    core.write(0x100, 0x0000_0F0F, 0xF, busy=1)
    assert core.abort == 1 and core.registers[0x100] == 0
