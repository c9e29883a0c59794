#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import reg_reads  # noqa: E402
import replay  # noqa: E402

CODE_SIGNALS = ("gain_code_o", "offset_code_o", "cutoff_code_o", "defect_o")


def read_beats(path):
    beats = []
    for number, fields in replay._rows(path, 4, "beat"):
        try:
            beat = (int(fields[0]), int(fields[1], 16), int(fields[2], 16), int(fields[3]))
        except ValueError as error:
            raise replay.TraceError(
                f"{path}:{number}: expected '<index> <tdata> <tuser> <tlast>'") from error
        if beat[0] != len(beats):
            raise replay.TraceError(f"{path}:{number}: beat index {beat[0]}, expected {len(beats)}")
        beats.append(beat)
    return beats


def llrs(data):
    return [((data >> (16 + 6 * i)) & 63) - (64 if (data >> (21 + 6 * i)) & 1 else 0)
            for i in range(16)]


def describe_beat(data, user, last):
    bits = "".join(str((data >> i) & 1) for i in range(16))
    erasures = "".join(str((data >> (112 + i)) & 1) for i in range(16))
    return f"bits {bits} llr {llrs(data)} erasures {erasures} tuser {user:02x} tlast {last}"


def beat_differences(want, got):
    """Names the first differing fields of two beats as (signal, expected, seen)."""
    (want_data, want_user, want_last), (got_data, got_user, got_last) = want, got
    found = []
    for i in range(16):
        if (want_data >> i) & 1 != (got_data >> i) & 1:
            found.append((f"tdata[{i}] bit {i}", (want_data >> i) & 1, (got_data >> i) & 1))
    for i, (a, b) in enumerate(zip(llrs(want_data), llrs(got_data))):
        if a != b:
            found.append((f"tdata[{16 + 6 * i + 5}:{16 + 6 * i}] llr {i}", a, b))
    for i in range(16):
        a, b = (want_data >> (112 + i)) & 1, (got_data >> (112 + i)) & 1
        if a != b:
            found.append((f"tdata[{112 + i}] erasure {i}", a, b))
    for i in range(5):
        if (want_user >> i) & 1 != (got_user >> i) & 1:
            found.append((f"tuser[{i}]", (want_user >> i) & 1, (got_user >> i) & 1))
    if want_last != got_last:
        found.append(("tlast", want_last, got_last))
    return found


def signed_code(name, value):
    return value - 256 * (value >> 7) if name == "offset_code_o" else value


def compare_codes(expected, adc_rows):
    """First cycle whose DAC codes or defect flag differ from the model, then the first
    mismatch and the count of differing cycles of every signal."""
    first = {}
    counts = dict.fromkeys(CODE_SIGNALS, 0)
    for (cycle, *want), row in zip(expected, adc_rows):
        seen = [row[3] & 255, row[4] & 255, row[5], row[6]]
        for name, a, b in zip(CODE_SIGNALS, want, seen):
            if a != b:
                counts[name] += 1
                first.setdefault(name, (cycle, signed_code(name, a), signed_code(name, b)))
    if not first:
        return None
    order = sorted(first, key=lambda name: first[name][0])
    cycle, a, b = first[order[0]]
    lines = [f"cycle {cycle}: {order[0]} expected {a}, seen {b}"]
    for name in order:
        cycle, a, b = first[name]
        lines.append(f"  {name}: {counts[name]} of {len(expected)} cycles differ, first in cycle "
                     f"{cycle} (expected {a}, seen {b})")
    return "\n".join(lines)


def compare_beats(expected, seen):
    """expected holds (model cycle, beat); seen holds the rows of the beat trace."""
    for index, ((cycle, want), got) in enumerate(zip(expected, seen)):
        want_fields = (want.data, want.user, want.last)
        got_fields = got[1:]
        if want_fields != got_fields:
            differences = beat_differences(want_fields, got_fields)
            signal, a, b = differences[0]
            lines = [f"beat {index} (accepted in cycle {cycle} by the model): {signal} "
                     f"expected {a}, seen {b} ({len(differences)} fields differ)",
                     f"  expected {describe_beat(*want_fields)}",
                     f"  seen     {describe_beat(*got_fields)}"]
            return "\n".join(lines)
    if len(expected) > len(seen):
        cycle = expected[len(seen)][0]
        return (f"beat count: expected {len(expected)}, seen {len(seen)} (the model accepted "
                f"beat {len(seen)} in cycle {cycle})")
    if len(expected) < len(seen):
        return f"beat count: expected {len(expected)}, seen {len(seen)}"
    return None


def judge(replayed, adc_rows, seen, no_stream=False):
    """Failures of one beam. no_stream declares a silent beam or one with its framer off, from
    which neither side may send a beat."""
    codes, beats, _, _ = replayed
    failures = []
    mismatch = compare_codes(codes, adc_rows)
    if mismatch:
        failures.append("dac codes: " + mismatch)
    mismatch = compare_beats(beats, seen)
    if mismatch:
        failures.append("stream: " + mismatch)
    if no_stream and (beats or seen):
        failures.append(f"stream: {len(beats)} beats from the model and {len(seen)} seen in a "
                        f"run declared without a stream")
    if not beats and not no_stream:
        failures.append("stream: the model produced no beat, so nothing was compared")
    return failures, len(codes), len(beats)


def run(regs, adc, beats_path, ready=None, reset_rows=replay.RESET_ROWS, beam=0, built_beams=1,
        no_stream=False):
    seen = read_beats(beats_path)
    replayed = replay.replay(regs, adc, ready, reset_rows, beam, built_beams)
    return judge(replayed, replay.read_adc(adc), seen, no_stream)


def report(prefix, outcome):
    """Prints the outcome of one beam and returns its exit status."""
    failures, cycles, beats = outcome
    for failure in failures:
        print(prefix + failure)
    if failures:
        print(f"{prefix}COMPARE FAILED")
        return 1
    print(f"{prefix}COMPARE PASSED: {cycles} cycles, {beats} beats")
    return 0


def write_qmon(path, qmon):
    """One line of status and results, then the 64 histogram bins."""
    with open(path, "w") as handle:
        handle.write(f"{qmon.busy} {qmon.done} {qmon.invalid} {qmon.jitter} {qmon.bits} "
                     f"{qmon.bit_errors} {qmon.error_events}\n")
        handle.write(" ".join(str(count) for count in qmon.histogram) + "\n")


def main():
    parser = argparse.ArgumentParser(description="first mismatch between the testbench traces "
                                                 "and the bit-true model")
    parser.add_argument("--regs", help="regs trace")
    parser.add_argument("--adc", required=True, help="adc trace")
    parser.add_argument("--beats", required=True, help="beat trace of the testbench")
    parser.add_argument("--ready", help="optional '<cycle> <tready>' trace")
    parser.add_argument("--reset-rows", type=int, default=replay.RESET_ROWS,
                        help="leading adc rows still in reset")
    parser.add_argument("--beams", type=int, default=1, help="beams of the build")
    parser.add_argument("--beam", type=int, action="append",
                        help="beam to compare, default every beam of the build; '{beam}' in a "
                             "trace path stands for the beam index")
    parser.add_argument("--no-stream", type=int, action="append", default=[], metavar="BEAM",
                        help="a beam that is silent or has its framer off, so neither side may "
                             "send a beat")
    parser.add_argument("--qmon", help="writes the quality monitor results after the last cycle")
    parser.add_argument("--reads", help="register reads to check against the model in the same "
                                        "replay, as reg_reads.py does")
    args = parser.parse_args()

    beams = args.beam or list(range(args.beams))
    paths = [args.adc, args.beats] + ([args.ready] if args.ready else [])
    if len(beams) > 1 and not all("{beam}" in path for path in paths):
        print("COMPARE FAILED: cannot run: several beams need '{beam}' in every trace path")
        return 2
    unbuilt = [beam for beam in beams if not 0 <= beam < args.beams]
    if unbuilt:
        print(f"COMPARE FAILED: cannot run: beam {unbuilt[0]} is not built in a build of "
              f"{args.beams}")
        return 2
    if args.reads and sorted(beams) != list(range(args.beams)):
        print("COMPARE FAILED: cannot run: the read check replays every beam of the build")
        return 2
    prefix = "" if args.beams == 1 else "beam {}: "

    # a trace that cannot be read or replayed is a failure, never a pass
    try:
        adc = {beam: replay.beam_path(args.adc, beam) for beam in beams}
        ready = {beam: replay.beam_path(args.ready, beam) for beam in beams}
        seen = {beam: read_beats(replay.beam_path(args.beats, beam)) for beam in beams}
        monitor = []
        rows = {beam: replay.read_adc(adc[beam]) for beam in beams}
        reads = reg_reads.ReadCheck(args.reads) if args.reads else None
        replayed = replay.replay_core(args.regs, adc, ready, args.reset_rows, args.beams,
                                      monitor, probe=reads if reads and reads.reads else None,
                                      adc_rows=rows)
        outcomes = {beam: judge(replayed[beam], rows[beam], seen[beam], beam in args.no_stream)
                    for beam in beams}
    except replay.TraceError as error:
        print(f"COMPARE FAILED: cannot run: {error}")
        return 2

    if args.qmon:
        write_qmon(args.qmon, monitor[0])

    statuses = [report(prefix.format(beam), outcomes[beam]) for beam in beams]
    if args.beams == 1:
        status = statuses[0]
    else:
        failed = [str(beam) for beam, status in zip(beams, statuses) if status]
        if failed:
            print(f"COMPARE FAILED: beams {', '.join(failed)}")
        else:
            print(f"COMPARE PASSED: beams {', '.join(str(beam) for beam in beams)}")
        status = 1 if failed else 0
    if reads:
        status |= reg_reads.report(*reads.result())
    return status


if __name__ == "__main__":
    sys.exit(main())
