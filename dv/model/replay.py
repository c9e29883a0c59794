#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from bittrue.beam import Beam  # noqa: E402
from bittrue.regs import RegisterFile  # noqa: E402

# rows of the adc trace that are written while the reset synchronizer still holds the core;
# the core leaves reset on the second edge after rst_ni rises, and the row written at an edge
# shows the cycle that ends there
RESET_ROWS = 2


def read_regs(path):
    writes = {}
    if path is None:
        return writes
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: expected '<cycle> <addr> <data>'")
            cycle, address, data = int(fields[0]), int(fields[1], 16), int(fields[2], 16)
            writes.setdefault(cycle, []).append((address, data))
    return writes


def read_adc(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 7:
                raise ValueError(f"{path}:{number}: expected 7 fields")
            rows.append([int(value) for value in fields])
    return rows


def read_ready(path, cycles):
    if path is None:
        return [1] * cycles
    with open(path) as handle:
        ready = [int(line.split()[1]) for line in handle if line.strip()]
    return ready + [1] * (cycles - len(ready))


def replay(regs_path, adc_path, ready_path=None, reset_rows=RESET_ROWS):
    """Runs beam 0 over the traces; returns the expected codes per cycle, the accepted beats and
    the interpolator strobes."""
    beam = Beam(RegisterFile())
    writes = read_regs(regs_path)
    adc = read_adc(adc_path)
    ready = read_ready(ready_path, len(adc))
    codes = []
    beats = []
    strobes = []
    for index, row in enumerate(adc):
        cycle = row[0]
        if index < reset_rows:
            if cycle in writes:
                raise ValueError(f"write in cycle {cycle}, inside the {reset_rows} reset rows")
            codes.append((cycle, 128, 0, 8, 0))
            continue
        result = beam.step((row[1] & 255, row[2] & 255), tready=ready[index],
                           writes=writes.get(cycle, ()))
        codes.append((cycle, result.gain_code, result.offset_code, result.cutoff_code, result.defect))
        if result.accepted is not None:
            beats.append(result.accepted)
        if result.strobe is not None:
            strobes.append((cycle, result.strobe.sample, result.strobe.defect))
    return codes, beats, strobes


def write_codes(path, codes):
    with open(path, "w") as handle:
        for cycle, gain, offset, cutoff, defect in codes:
            handle.write(f"{cycle} {gain} {offset} {cutoff} {defect}\n")


def write_beats(path, beats):
    with open(path, "w") as handle:
        for index, beat in enumerate(beats):
            handle.write(f"{index} {beat.data:032x} {beat.user:02x} {beat.last}\n")


def main():
    parser = argparse.ArgumentParser(description="bit-true replay of testbench traces")
    parser.add_argument("--regs", help="regs trace")
    parser.add_argument("--adc", required=True, help="adc trace")
    parser.add_argument("--ready", help="optional '<cycle> <tready>' trace, default always ready")
    parser.add_argument("--reset-rows", type=int, default=RESET_ROWS,
                        help="leading adc rows still in reset")
    parser.add_argument("--out", required=True, help="output prefix")
    args = parser.parse_args()
    codes, beats, strobes = replay(args.regs, args.adc, args.ready, args.reset_rows)
    write_codes(f"{args.out}.codes", codes)
    write_beats(f"{args.out}.beats", beats)
    with open(f"{args.out}.strobes", "w") as handle:
        for cycle, sample, defect in strobes:
            handle.write(f"{cycle} {sample} {defect}\n")
    print(f"{len(codes)} cycles, {len(beats)} beats")


if __name__ == "__main__":
    main()
