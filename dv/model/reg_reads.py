#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import replay  # noqa: E402

HF_ADDRESSES = {0x06C: "HF_PULL", 0x070: "HF_CTRL", 0x074: "HF_STATUS", 0x078: "HF_FREQ", 0x07C: "HF_SHARED"}
BEAM_FREQ = 0x018
BEAM_FREQ_AVG = 0x01C


def read_trace(path):
    """Register reads as (cycle, address, value) in the order they were executed."""
    reads = []
    for number, fields in replay._rows(path, 3, "reads"):
        try:
            reads.append((int(fields[0]), int(fields[1], 16), int(fields[2], 16)))
        except ValueError as error:
            raise replay.TraceError(
                f"{path}:{number}: expected '<cycle> <hex address> <hex value>'") from error
    return reads


def sign_extend20(word):
    word &= 0xFFFFF
    return word - (1 << 20) if word & 0x80000 else word


def model_read(core, address):
    """The model's value of a register after the cycle that executed the read."""
    if hasattr(core, "read"):
        return core.read(address) & 0xFFFF_FFFF
    beam, offset = address >> 12, address & 0xFFF
    if beam:
        status = core.beams[beam - 1].timing.status()
        if offset == BEAM_FREQ:
            return sign_extend20(status["freq"]) & 0xFFFFF
        if offset == BEAM_FREQ_AVG:
            return sign_extend20(status["freq_avg"]) & 0xFFFFF
    raise replay.TraceError(f"the model cannot read {HF_ADDRESSES.get(address, hex(address))}")


class ReadCheck:
    """A probe of a replay that compares each logged read with the model's register."""

    def __init__(self, reads_path):
        self.reads = read_trace(reads_path)
        self.wanted = {}
        for cycle, address, value in self.reads:
            self.wanted.setdefault(cycle, []).append((address, value))
        self.failures = []
        self.seen = set()

    def __call__(self, cycle, core):
        for address, value in self.wanted.get(cycle, ()):
            self.seen.add(cycle)
            expected = model_read(core, address)
            if expected != value:
                name = HF_ADDRESSES.get(address, f"{address:04x}")
                self.failures.append(f"cycle {cycle}: {name} reads {value:08x}, "
                                     f"model {expected:08x}")

    def result(self):
        if not self.reads:
            return ["no read was logged"], 0
        failures = list(self.failures)
        missed = sorted(set(self.wanted) - self.seen)
        if missed:
            failures.append(f"{len(missed)} reads outside the traces, first in cycle {missed[0]}")
        return failures, len(self.reads)


def check(regs, adc, ready, reads_path, beams):
    """Replays every beam and compares each logged read with the model's register."""
    reads = ReadCheck(reads_path)
    if not reads.reads:
        return reads.result()
    adc_paths = {beam: replay.beam_path(adc, beam) for beam in range(beams)}
    ready_paths = {beam: replay.beam_path(ready, beam) for beam in range(beams)}
    replay.replay_core(regs, adc_paths, ready_paths, built_beams=beams, probe=reads)
    return reads.result()


def report(failures, count):
    for line in failures[:10]:
        print(line)
    if failures:
        print(f"REG READS FAILED: {len(failures)} of {count} reads")
        return 1
    print(f"REG READS PASSED: {count} reads")
    return 0


def main():
    parser = argparse.ArgumentParser(description="register reads against the bit-true model")
    parser.add_argument("--regs", required=True)
    parser.add_argument("--adc", required=True, help="adc trace with '{beam}'")
    parser.add_argument("--ready", help="ready trace with '{beam}'")
    parser.add_argument("--reads", required=True)
    parser.add_argument("--beams", type=int, default=4)
    args = parser.parse_args()
    try:
        failures, count = check(args.regs, args.adc, args.ready, args.reads, args.beams)
    except replay.TraceError as error:
        print(f"REG READS FAILED: cannot run: {error}")
        return 2
    return report(failures, count)


if __name__ == "__main__":
    sys.exit(main())
