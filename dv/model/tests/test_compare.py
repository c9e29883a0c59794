import pytest

import channel
import afe_loop as closed_loop
import compare
import replay


@pytest.fixture(scope="module")
def traces(tmp_path_factory):
    """Closed-loop run of the model behind a plain VGA and ADC, written as testbench traces."""
    folder = tmp_path_factory.mktemp("traces")
    params = channel.ChannelParams(bits=3000, seed=8, snr_db=26, frame_len=512, first_sync=300)
    case = channel.synthesize(params)
    writes = closed_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1)
    writes.update({4: [(0x064, 0)], 5: [(0x040, 0x0004_0003)]})
    writes.update(closed_loop.preeq_writes(params, 4))
    adc_rows, beats, _ = closed_loop.run(case, writes)

    # the testbench writes two rows while the reset synchronizer still holds the core
    shift = replay.RESET_ROWS
    with open(folder / "regs.trace", "w") as handle:
        for t in sorted(writes):
            for address, data in writes[t]:
                handle.write(f"{t + shift} {address:x} {data:x}\n")
    with open(folder / "adc.trace", "w") as handle:
        for cycle in range(shift):
            handle.write(f"{cycle} 0 0 128 0 8 0\n")
        for row in adc_rows:
            handle.write(" ".join(str(v) for v in (row[0] + shift,) + tuple(row[1:])) + "\n")
    replay.write_beats(folder / "beats.trace", beats)
    return folder, case, beats


def run_compare(folder, beats_name, adc_name="adc.trace", monkeypatch=None, extra=()):
    import sys
    argv = ["compare.py", "--regs", str(folder / "regs.trace"), "--adc", str(folder / adc_name),
            "--beats", str(folder / beats_name), *extra]
    monkeypatch.setattr(sys, "argv", argv)
    return compare.main()


def test_stream_carries_the_sent_bits(traces):
    folder, case, beats = traces
    assert len(beats) >= 64
    first = beats[0]
    assert first.user & 1
    bits = [(first.data >> i) & 1 for i in range(16)]
    start = case.syncs[0]
    assert bits == case.bits[start:start + 16].tolist()


def test_matching_traces_pass(traces, monkeypatch, capsys):
    folder, _, _ = traces
    assert run_compare(folder, "beats.trace", monkeypatch=monkeypatch) == 0
    assert "COMPARE PASSED" in capsys.readouterr().out


def test_changed_llr_is_reported(traces, monkeypatch, capsys):
    folder, _, _ = traces
    lines = (folder / "beats.trace").read_text().splitlines()
    index, data, user, last = lines[5].split()
    lines[5] = f"{index} {int(data, 16) ^ (1 << 40):032x} {user} {last}"
    (folder / "bad_beats.trace").write_text("\n".join(lines) + "\n")
    assert run_compare(folder, "bad_beats.trace", monkeypatch=monkeypatch) == 1
    out = capsys.readouterr().out
    assert "beat 5 (accepted in cycle" in out
    assert "tdata[45:40] llr 4 expected" in out


def test_changed_gain_code_is_reported(traces, monkeypatch, capsys):
    folder, _, _ = traces
    lines = (folder / "adc.trace").read_text().splitlines()
    fields = lines[1002].split()
    fields[3] = str((int(fields[3]) + 1) % 256)
    lines[1002] = " ".join(fields)
    (folder / "bad_adc.trace").write_text("\n".join(lines) + "\n")
    assert run_compare(folder, "beats.trace", "bad_adc.trace", monkeypatch=monkeypatch) == 1
    assert "cycle 1002: gain_code_o expected" in capsys.readouterr().out


def test_missing_trace_fails_to_run(traces, monkeypatch, capsys):
    folder, _, _ = traces
    assert run_compare(folder, "no_such.trace", monkeypatch=monkeypatch) == 2
    assert "COMPARE FAILED: cannot run" in capsys.readouterr().out


def test_gap_in_adc_trace_fails_to_run(traces, monkeypatch, capsys):
    folder, _, _ = traces
    lines = (folder / "adc.trace").read_text().splitlines()
    del lines[700]
    (folder / "gap_adc.trace").write_text("\n".join(lines) + "\n")
    assert run_compare(folder, "beats.trace", "gap_adc.trace", monkeypatch=monkeypatch) == 2
    assert "cycle 701 follows cycle 699" in capsys.readouterr().out


def test_short_ready_trace_fails_to_run(traces, monkeypatch, capsys):
    folder, _, _ = traces
    (folder / "short_ready.trace").write_text("".join(f"{t} 1\n" for t in range(100)))
    extra = ("--ready", str(folder / "short_ready.trace"))
    assert run_compare(folder, "beats.trace", monkeypatch=monkeypatch, extra=extra) == 2
    assert "no tready for cycle 100" in capsys.readouterr().out


def test_lost_beat_row_fails_to_run(traces, monkeypatch, capsys):
    folder, _, _ = traces
    lines = (folder / "beats.trace").read_text().splitlines()
    del lines[3]
    (folder / "lost_beats.trace").write_text("\n".join(lines) + "\n")
    assert run_compare(folder, "lost_beats.trace", monkeypatch=monkeypatch) == 2
    assert "beat index 4, expected 3" in capsys.readouterr().out
