#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import replay  # noqa: E402

CODE_FIELDS = ("gain_code", "offset_code", "cutoff_code", "defect")


def read_beats(path):
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 4:
                raise ValueError(f"{path}:{number}: expected '<index> <tdata> <tuser> <tlast>'")
            beats.append((int(fields[0]), int(fields[1], 16), int(fields[2], 16), int(fields[3])))
    return beats


def describe_beat(data, user, last):
    bits = "".join(str((data >> i) & 1) for i in range(16))
    llrs = [((data >> (16 + 6 * i)) & 63) - (64 if (data >> (21 + 6 * i)) & 1 else 0)
            for i in range(16)]
    erasures = "".join(str((data >> (112 + i)) & 1) for i in range(16))
    return f"bits {bits} llr {llrs} erasures {erasures} tuser {user:02x} tlast {last}"


def compare_codes(expected, adc_rows):
    """First cycle whose DAC codes or defect flag differ from the model."""
    for (cycle, *want), row in zip(expected, adc_rows):
        seen = [row[3] & 255, row[4] & 255, row[5], row[6]]
        for name, a, b in zip(CODE_FIELDS, want, seen):
            if a != b:
                return f"cycle {cycle}: {name} expected {a}, seen {b}"
    return None


def compare_beats(expected, seen):
    for index, (want, got) in enumerate(zip(expected, seen)):
        want_fields = (want.data, want.user, want.last)
        got_fields = got[1:]
        if want_fields != got_fields:
            return (f"beat {index}:\n  expected {describe_beat(*want_fields)}\n"
                    f"  seen     {describe_beat(*got_fields)}")
    if len(expected) != len(seen):
        return f"beat count: expected {len(expected)}, seen {len(seen)}"
    return None


def main():
    parser = argparse.ArgumentParser(description="first mismatch between the testbench traces "
                                                 "and the bit-true model")
    parser.add_argument("--regs", help="regs trace")
    parser.add_argument("--adc", required=True, help="adc trace")
    parser.add_argument("--beats", required=True, help="beat trace of the testbench")
    parser.add_argument("--ready", help="optional '<cycle> <tready>' trace")
    parser.add_argument("--reset-rows", type=int, default=replay.RESET_ROWS,
                        help="leading adc rows still in reset")
    args = parser.parse_args()

    codes, beats, _ = replay.replay(args.regs, args.adc, args.ready, args.reset_rows)
    adc_rows = replay.read_adc(args.adc)
    failures = []
    mismatch = compare_codes(codes, adc_rows)
    if mismatch:
        failures.append("dac codes: " + mismatch)
    mismatch = compare_beats(beats, read_beats(args.beats))
    if mismatch:
        failures.append("stream: " + mismatch)
    if not beats:
        failures.append("stream: the model produced no beat, so nothing was compared")

    for failure in failures:
        print(failure)
    if failures:
        print("COMPARE FAILED")
        return 1
    print(f"COMPARE PASSED: {len(codes)} cycles, {len(beats)} beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
