import pytest

import afe_loop as closed_loop
import channel
import compare
import replay
from bittrue.beam import Beam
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
    assert "beam 4: COMPARE FAILED: cannot run" in capsys.readouterr().out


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
