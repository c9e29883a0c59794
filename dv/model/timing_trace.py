#!/usr/bin/env python3
import argparse
import json
import sys
import tempfile
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import replay  # noqa: E402
from bittrue import beam as beam_model  # noqa: E402
from bittrue import timing as timing_model  # noqa: E402

STATES = ("PULL_IN", "ACQUIRE", "TRACK")

# register fields as (address, low bit, width), and the reset values of their registers
FIELDS = {
    "pd_amp_thr": (0x40, 16, 8),
    "kp_acq_shift": (0x44, 0, 5), "kp_trk_shift": (0x44, 8, 5),
    "ki_acq_shift": (0x44, 16, 5), "ki_trk_shift": (0x44, 24, 5),
    "fd_win_shift": (0x48, 0, 4), "fd_lock_thr": (0x48, 8, 8), "ph_lock_thr": (0x48, 16, 8),
    "favg_shift": (0x48, 24, 4),
    "ph_exit_thr": (0x4C, 0, 8), "ph_exit_shift": (0x4C, 8, 4), "fd_grid_thr": (0x4C, 16, 8),
    "reacq_level": (0x4C, 24, 6),
}
RESET = {0x40: 0x0004_0003, 0x44: 0x0C09_0502, 0x48: 0x0D80_8006, 0x4C: 0x0080_0580}


class RecordingTiming(timing_model.Timing):
    """The timing model with every strobe, used crossing and state change logged."""

    def __init__(self, *args, **kwargs):
        self.strobes = []
        self.crossings = []
        self.changes = []
        super().__init__(*args, **kwargs)

    def step(self, lanes, *args, **kwargs):
        cycle = self.cycle_count
        result = super().step(lanes, *args, **kwargs)
        if result[3] is not None:
            self.strobes.append((cycle, result[2], lanes.mode))
        return result

    def loop(self, detected, strobe, hold, cfg, nco, hf=timing_model.NO_AID):
        before = self.state
        super().loop(detected, strobe, hold, cfg, nco, hf)
        if detected is not None and self.state != timing_model.PULL_IN and not hold:
            passed = self.stage1.track_good if before == timing_model.TRACK else self.stage1.good
            self.crossings.append((self.cycle_count, detected[0], before, passed))
        if self.state != before:
            self.changes.append((self.cycle_count, before, self.state, self.acc))


def set_fields(address, data, settings):
    for name, value in settings.items():
        where, low, width = FIELDS[name]
        if address == where:
            mask = ((1 << width) - 1) << low
            data = (data & ~mask) | ((int(value) << low) & mask)
    return data


def replace_fields(regs_path, settings, out_path):
    """Copies a regs trace with the given timing fields replaced in every write of their
    register. A register that the trace never writes gets one write from its reset value, in
    the cycle of the first timing register write."""
    rows = [line.split() for line in Path(regs_path).read_text().splitlines() if line.split()]
    written = {int(fields[1], 16) for fields in rows}
    missing = sorted({FIELDS[name][0] for name in settings} - written)
    lines = []
    for fields in rows:
        address = int(fields[1], 16)
        if missing and address in RESET:
            for where in missing:
                data = set_fields(where, RESET[where], settings)
                lines.append(f"{fields[0]} {where:04x} {data:08x} f")
            missing = []
        fields[2] = f"{set_fields(address, int(fields[2], 16), settings):08x}"
        lines.append(" ".join(fields))
    if missing:
        raise replay.TraceError(f"{regs_path}: no timing register write to place "
                                f"{', '.join(hex(where) for where in missing)} beside")
    Path(out_path).write_text("\n".join(lines) + "\n")


def channel_start(adc_path):
    """Trace cycle before the first sample of the waveform reaches the ADC."""
    for line in open(adc_path):
        fields = line.split()
        if fields[1] != "0" or fields[2] != "0":
            return int(fields[0]) - 1
    raise replay.TraceError(f"{adc_path}: no sample of the waveform")


def slips_of(positions, first):
    """Slips from strobe first on: each strobe's bit position less its count, with a slip
    where that offset moves by more than three quarters of a bit from the last whole value."""
    offset = positions - np.arange(positions.size)
    level = round(float(np.median(offset[first:first + 200])))
    found = []
    for index in range(first, positions.size):
        if abs(offset[index] - level) > 0.75:
            step = round(offset[index] - level)
            level += step
            found.append((int(positions[index]), step))
    return found


def study(run, beams, built, settings, window):
    run = Path(run)
    regs = run / "regs.trace"
    with tempfile.TemporaryDirectory() as scratch:
        if settings:
            regs = Path(scratch) / "regs.trace"
            replace_fields(run / "regs.trace", settings, regs)
        # every traced beam is replayed, because a silent beam changes the shared pull-in
        # and H of an aided build as well as the canceller of its neighbours
        traced = sorted(set(beams) | {b for b in range(built)
                                      if (run / f"adc{b}.trace").exists()})
        beam_model.Timing = RecordingTiming
        cores = []
        try:
            replay.replay_core(str(regs), {b: str(run / f"adc{b}.trace") for b in traced},
                               {b: str(run / f"ready{b}.trace") for b in traced},
                               built_beams=built,
                               probe=lambda cycle, core: cores.append(core) if not cores else None)
        finally:
            beam_model.Timing = timing_model.Timing
    first_row = int(open(run / f"adc{beams[0]}.trace").readline().split()[0])
    shift = first_row + replay.RESET_ROWS - channel_start(run / f"adc{beams[0]}.trace")

    report = {}
    for b in beams:
        timing = cores[0].beams[b].timing
        meta = json.loads((run / f"beam{b}.json").read_text())
        osr = meta["params"]["osr"]
        lanes = 2 if osr == 4 else 1
        period = meta["samples_per_bit"] / (osr // 4)

        def bit(cycle, remainder=0):
            return (lanes * (cycle + shift) + remainder / timing_model.ONE
                    - meta["bit0_time"] / (osr // 4)) / period

        def error_percent(acc):
            return 100.0 * ((4.0 + (acc >> 12) / timing_model.ONE) / period - 1.0)

        positions = np.array([bit(cycle, remainder) for cycle, remainder, _ in timing.strobes])
        first = 0
        if timing.changes:
            first = int(np.searchsorted([c for c, _, _ in timing.strobes], timing.changes[0][0]))
        slips = slips_of(positions, first) if positions.size > first else []
        changes = [(round(bit(cycle)), STATES[before], STATES[after], round(error_percent(acc), 3))
                   for cycle, before, after, acc in timing.changes]
        rows = []
        crossings = np.array([(bit(cycle), error / timing_model.ONE, state, passed)
                              for cycle, error, state, passed in timing.crossings])
        for start in range(0, int(positions[-1]) if positions.size else 0, window):
            inside = crossings[(crossings[:, 0] >= start) & (crossings[:, 0] < start + window)] \
                if crossings.size else crossings
            if inside.size == 0:
                continue
            rows.append(dict(bits=start, state=STATES[int(inside[-1, 2])],
                             rms=round(float(np.sqrt(np.mean(inside[:, 1] ** 2))), 3),
                             passed=round(float(np.mean(inside[:, 3])), 3),
                             slips=sum(start <= where < start + window for where, _ in slips)))
        report[b] = dict(changes=changes, slips=slips, windows=rows)
    return report


def main():
    parser = argparse.ArgumentParser(description="timing loop of each beam of a top-level run, "
                                                 "replayed by the bit-true model")
    parser.add_argument("run", help="run folder with regs.trace, adc{b}.trace, ready{b}.trace "
                                    "and the channel's beam{b}.json")
    parser.add_argument("--beams", default="0", help="beams to replay, comma-separated")
    parser.add_argument("--built", type=int, default=4, help="beams of the build")
    parser.add_argument("--settings", default="{}",
                        help="JSON object of timing fields in register units that replace "
                             "those of the run")
    parser.add_argument("--window", type=int, default=500, help="bits per table row")
    parser.add_argument("--out", help="result file (JSON)")
    args = parser.parse_args()
    beams = [int(b) for b in args.beams.split(",")]
    settings = json.loads(args.settings)
    unknown = sorted(set(settings) - set(FIELDS))
    if unknown:
        parser.error(f"unknown timing fields {unknown}")
    try:
        report = study(args.run, beams, args.built, settings, args.window)
    except replay.TraceError as error:
        print(f"TIMING TRACE FAILED: {error}")
        return 2
    if settings:
        print("settings " + json.dumps(settings))
    for b, found in report.items():
        entries = [c for c in found["changes"] if c[2] == "TRACK"]
        exits = [c for c in found["changes"] if c[1] == "TRACK"]
        print(f"beam {b}: first TRACK at bit {entries[0][0] if entries else None}, "
              f"{len(exits)} exits, {len(found['slips'])} slips")
        for where, before, after, error in found["changes"]:
            print(f"  bit {where:6d}  {before} to {after}, frequency error {error:+.3f} %")
        print("  slips at bits " + " ".join(f"{where}{'+' if step > 0 else '-'}"
                                            for where, step in found["slips"]))
        for row in found["windows"]:
            print(f"  bits {row['bits']:6d}  {row['state']:8s} rms error {row['rms']:.2f} "
                  f"sample, {row['passed']:.2f} inside the threshold, {row['slips']} slips")
    if args.out:
        Path(args.out).write_text(json.dumps({str(b): r for b, r in report.items()}, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
