#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import replay  # noqa: E402


def read_taps(path):
    """Tap reads as (cycle, beam, neighbour, index, value) in the order they were executed."""
    reads = []
    for number, fields in replay._rows(path, 5, "taps"):
        try:
            cycle, beam, neighbour, index = (int(value) for value in fields[:4])
            value = int(fields[4], 16)
        except ValueError as error:
            raise replay.TraceError(
                f"{path}:{number}: expected '<cycle> <beam> <neighbour> <tap> <hex value>'"
            ) from error
        reads.append((cycle, beam, neighbour, index, value))
    return reads


def check(regs, adc, ready, taps, beams):
    """Replays every beam and compares each logged tap read with the model's tap of the
    cycle that executed it. Returns the failure lines and the number of reads checked."""
    reads = read_taps(taps)
    if not reads:
        return ["no tap read was logged"], 0
    wanted = {}
    for cycle, beam, neighbour, index, value in reads:
        wanted.setdefault(cycle, []).append((beam, neighbour, index, value))
    failures = []
    seen = set()

    def probe(cycle, core):
        for beam, neighbour, index, value in wanted.get(cycle, ()):
            seen.add(cycle)
            path = core.beams[beam].canceller
            expected = path.out.coef[neighbour][index] & 0xFFFF
            if expected != value:
                failures.append(f"cycle {cycle}: beam {beam} XTC_TAP[{neighbour}][{index}] "
                                f"reads {value:04x}, model {expected:04x}")

    adc_paths = {beam: replay.beam_path(adc, beam) for beam in range(beams)}
    ready_paths = {beam: replay.beam_path(ready, beam) for beam in range(beams)}
    replay.replay_core(regs, adc_paths, ready_paths, built_beams=beams, probe=probe)
    missed = sorted(set(wanted) - seen)
    if missed:
        failures.append(f"{len(missed)} tap reads outside the traces, first in cycle {missed[0]}")
    return failures, len(reads)


def main():
    parser = argparse.ArgumentParser(description="canceller tap reads against the bit-true model")
    parser.add_argument("--regs", required=True)
    parser.add_argument("--adc", required=True, help="adc trace with '{beam}'")
    parser.add_argument("--ready", help="ready trace with '{beam}'")
    parser.add_argument("--taps", required=True)
    parser.add_argument("--beams", type=int, default=4)
    args = parser.parse_args()
    try:
        failures, count = check(args.regs, args.adc, args.ready, args.taps, args.beams)
    except replay.TraceError as error:
        print(f"XTC TAPS FAILED: cannot run: {error}")
        return 2
    for line in failures[:10]:
        print(line)
    if failures:
        print(f"XTC TAPS FAILED: {len(failures)} of {count} reads")
        return 1
    print(f"XTC TAPS PASSED: {count} reads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
