#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from bittrue.core import Core  # noqa: E402

# rows of the adc trace that are written while the reset synchronizer still holds the core;
# the core leaves reset on the second edge after rst_ni rises, and the row written at an edge
# shows the cycle that ends there
RESET_ROWS = 2


class TraceError(Exception):
    pass


def _rows(path, width, what):
    try:
        handle = open(path)
    except OSError as error:
        raise TraceError(f"cannot read the {what} trace: {error}") from error
    rows = []
    with handle:
        widths = width if isinstance(width, tuple) else (width,)
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) not in widths:
                expected = " or ".join(str(value) for value in widths)
                raise TraceError(f"{path}:{number}: expected {expected} fields, "
                                 f"found {len(fields)}")
            rows.append((number, fields))
    return rows


def read_regs(path):
    """Executed writes by cycle. A row without strobes is a whole-register write."""
    writes = {}
    if path is None:
        return writes
    for number, fields in _rows(path, (3, 4), "regs"):
        try:
            cycle, address, data = int(fields[0]), int(fields[1], 16), int(fields[2], 16)
            strobes = int(fields[3], 16) if len(fields) == 4 else 0xF
        except ValueError as error:
            raise TraceError(
                f"{path}:{number}: expected '<cycle> <addr> <data> [<strobes>]'") from error
        if strobes > 0xF:
            raise TraceError(f"{path}:{number}: strobes {fields[3]} wider than four bytes")
        writes.setdefault(cycle, []).append((address, data, strobes))
    return writes


def read_adc(path):
    rows = []
    for number, fields in _rows(path, 7, "adc"):
        try:
            row = [int(value) for value in fields]
        except ValueError as error:
            raise TraceError(f"{path}:{number}: expected seven decimal integers") from error
        if rows and row[0] != rows[-1][0] + 1:
            # a gap is a reset or a missed row, and the model cannot replay either
            raise TraceError(f"{path}:{number}: cycle {row[0]} follows cycle {rows[-1][0]}")
        rows.append(row)
    if not rows:
        raise TraceError(f"{path}: the adc trace is empty")
    return rows


def read_ready(path, adc):
    """tready per adc row, matched by cycle; always ready without a file."""
    if path is None:
        return [1] * len(adc)
    ready = {}
    for number, fields in _rows(path, 2, "ready"):
        try:
            ready[int(fields[0])] = int(fields[1])
        except ValueError as error:
            raise TraceError(f"{path}:{number}: expected '<cycle> <tready>'") from error
    missing = [row[0] for row in adc if row[0] not in ready]
    if missing:
        raise TraceError(f"{path}: no tready for cycle {missing[0]} of the adc trace "
                         f"({len(missing)} cycles missing)")
    return [ready[row[0]] for row in adc]


def replay(regs_path, adc_path, ready_path=None, reset_rows=RESET_ROWS, beam_index=0,
           built_beams=1):
    """Runs one beam of a build over the traces; returns the expected codes per cycle, the
    accepted beats with their cycles, the interpolator strobes and the post-equalized
    samples."""
    return replay_core(regs_path, {beam_index: adc_path}, {beam_index: ready_path}, reset_rows,
                       built_beams)[beam_index]


def replay_core(regs_path, adc_paths, ready_paths=None, reset_rows=RESET_ROWS, built_beams=1,
                monitor=None, probe=None, adc_rows=None):
    """Runs every beam of a build with the shared calibration sequencer and quality monitor.
    adc_paths and ready_paths map a beam to its traces. A beam without an adc trace reads
    silence, which is exact only while the sequencer leaves that beam alone. Returns the
    replay of replay() for every beam with a trace. A monitor list receives the quality
    monitor as it stands after the last cycle. A probe is called as probe(cycle, core) after
    every replayed cycle. adc_rows may hold the rows of read_adc() for some of the paths."""
    ready_paths = ready_paths or {}
    for beam in adc_paths:
        if not 0 <= beam < built_beams:
            raise TraceError(f"beam {beam} is not built in a build of {built_beams}")
    writes = read_regs(regs_path)
    traced = sorted(adc_paths)
    adc_rows = adc_rows or {}
    adc = {beam: adc_rows[beam] if beam in adc_rows else read_adc(adc_paths[beam])
           for beam in traced}
    ready = {beam: read_ready(ready_paths.get(beam), adc[beam]) for beam in traced}
    reference = adc[traced[0]]
    for beam in traced:
        rows = adc[beam]
        if len(rows) <= reset_rows:
            raise TraceError(f"{adc_paths[beam]}: {len(rows)} rows, no cycle after the "
                             f"{reset_rows} reset rows")
        if (rows[0][0], rows[-1][0]) != (reference[0][0], reference[-1][0]):
            raise TraceError(f"{adc_paths[beam]}: cycles {rows[0][0]} to {rows[-1][0]}, the adc "
                             f"trace of beam {traced[0]} has {reference[0][0]} to "
                             f"{reference[-1][0]}")
    first, last = reference[reset_rows][0], reference[-1][0]
    outside = sorted(cycle for cycle in writes if cycle < first)
    if outside:
        raise TraceError(f"register write in cycle {outside[0]}, before the first cycle out of "
                         f"reset ({first})")

    core = Core(built_beams)
    silence = (0, 0)
    replays = {beam: ([], [], [], []) for beam in traced}
    for index, row in enumerate(reference):
        cycle = row[0]
        if index < reset_rows:
            for beam in traced:
                replays[beam][0].append((cycle, 128, 0, 8, 0))
            continue
        adcs = [silence] * built_beams
        readies = [1] * built_beams
        for beam in traced:
            sample = adc[beam][index]
            adcs[beam] = (sample[1] & 255, sample[2] & 255)
            readies[beam] = ready[beam][index]
        results = core.step(adcs, readies, writes.get(cycle, ()))
        if probe is not None:
            probe(cycle, core)
        for beam in traced:
            result = results[beam]
            codes, beats, strobes, equalized = replays[beam]
            codes.append((cycle, result.gain_code, result.offset_code, result.cutoff_code,
                          result.defect))
            if result.accepted is not None:
                beats.append((cycle, result.accepted))
            if result.strobe is not None:
                strobes.append((cycle, result.strobe.sample, result.strobe.defect))
            if result.eq is not None and result.eq.valid:
                equalized.append((cycle, result.eq.sample, result.eq.defect))
    if monitor is not None:
        monitor.append(core.qmon)
    late = sorted(cycle for cycle in writes if cycle > last)
    if late:
        print(f"note: {len(late)} register writes after the last adc row ({last}) not replayed")
    return replays


def beam_path(template, beam):
    """Trace path of one beam; '{beam}' in the path stands for the beam index."""
    return None if template is None else template.replace("{beam}", str(beam))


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
    parser.add_argument("--beams", type=int, default=1, help="beams of the build")
    parser.add_argument("--beam", type=int, default=0,
                        help="beam to replay; '{beam}' in a trace path stands for it")
    parser.add_argument("--out", required=True, help="output prefix")
    args = parser.parse_args()
    try:
        codes, beats, strobes, equalized = replay(
            args.regs, beam_path(args.adc, args.beam), beam_path(args.ready, args.beam),
            args.reset_rows, args.beam, args.beams)
    except TraceError as error:
        print(f"REPLAY FAILED: {error}")
        return 2
    write_codes(f"{args.out}.codes", codes)
    write_beats(f"{args.out}.beats", [beat for _, beat in beats])
    for suffix, rows in (("strobes", strobes), ("eq", equalized)):
        with open(f"{args.out}.{suffix}", "w") as handle:
            for cycle, sample, defect in rows:
                handle.write(f"{cycle} {sample} {defect}\n")
    print(f"{len(codes)} cycles, {len(beats)} beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
