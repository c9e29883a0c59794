#!/usr/bin/env python3
import argparse
import json
from dataclasses import replace
from multiprocessing import Pool
from pathlib import Path

import numpy as np

import afe_loop
import channel
import float_rx
import xtalk
from bittrue.beam import Beam
from bittrue.timing import ACQUIRE, PULL_IN, TRACK

BEAM = 1
SKIP = 6000
LIMITS = (128, 144, 160, 170)
AVERAGE_SHIFT = 4


def timing_writes(settings, cycle):
    """TIM_LOCK and TIM_TRACK with the reset values of every field not in settings."""
    fields = dict(fd_win_shift=6, fd_lock_thr=128, ph_lock_thr=128, favg_shift=13,
                  ph_exit_thr=128, ph_exit_shift=5, fd_grid_thr=128, reacq_level=0)
    fields.update(settings)
    control = fields.pop("tim_ctrl", 0x0004_0003)
    gains = 0x0C09_0502
    if "kp_trk_shift" in fields or "ki_trk_shift" in fields:
        gains = (2 | fields.pop("kp_trk_shift", 5) << 8 | 9 << 16
                 | fields.pop("ki_trk_shift", 12) << 24)
    lock = (fields["fd_win_shift"] | fields["fd_lock_thr"] << 8 | fields["ph_lock_thr"] << 16
            | fields["favg_shift"] << 24)
    track = (fields["ph_exit_thr"] | fields["ph_exit_shift"] << 8 | fields["fd_grid_thr"] << 16
             | fields["reacq_level"] << 24)
    return {cycle: [(0x048, lock)], cycle + 1: [(0x04C, track)], cycle + 2: [(0x040, control)],
            cycle + 3: [(0x044, gains)]}


def beam_case(path, snr, bits, crosstalk):
    base = channel.load_params(path)
    params = xtalk.tracks_params(base, bits, snr, -16.0 if crosstalk else None)
    return channel.synthesize_tracks(params)[BEAM]


def fractions(values, limits):
    values = np.abs(np.asarray(values, dtype=float))
    if values.size == 0:
        return {str(limit): None for limit in limits}
    return {str(limit): float(np.mean(values < limit)) for limit in limits}


def clean_windows(windows, size=64):
    """Fraction of closed windows that pass the count and off-grid tests at each grid
    threshold. The residual that closes a window joins the next one, which moves no count
    by more than one."""
    out = {}
    for limit in LIMITS:
        clean = 0
        for rho in windows:
            used = len(rho)
            off = sum(1 for value in rho if abs(value) >= 4 * limit)
            clean += max(1, size >> 4) <= used <= (size >> 2) + (size >> 3) and off <= used >> 1
        out[str(limit)] = clean / len(windows) if windows else None
    return out


def run_point(point):
    case = beam_case(point["case"], point["snr"], point["bits"], point["xtalk"])
    writes = {**afe_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1)}
    writes.update(afe_loop.preeq_writes(case.params, 4))
    writes.update(timing_writes(point.get("timing", {}), 60))
    beam = Beam()

    # detected bits as they leave the soft-output unit
    bits = []
    detector_step = beam.detector.step

    def record(*args, **kwargs):
        bit, tentative = detector_step(*args, **kwargs)
        if bit is not None:
            bits.append(bit.bit)
        return bit, tentative

    beam.detector.step = record

    pairs = case.samples.reshape(-1, 2)
    jump = point.get("jump")
    gain, offset = 128, 0
    state = PULL_IN
    entries, exits = [], []
    phase_errors = {ACQUIRE: [], TRACK: []}
    rho = {"all": [], "clean": 0, "windows": 0}
    windows = []
    window_rho = []
    magnitude = {PULL_IN: [], ACQUIRE: [], TRACK: []}
    jump_magnitude = []
    average = 0
    average_trace = []
    t = 0
    source = 0
    while source < pairs.shape[0]:
        if jump is not None and t == jump:
            source += 1
        pair = pairs[source]
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        signed_offset = offset - 256 if offset > 127 else offset
        adc = [int(np.clip(np.round(v * scale + 0.5 * signed_offset), -128, 127)) for v in pair]
        result = beam.step((adc[0] & 255, adc[1] & 255), writes=writes.get(t, ()))
        gain, offset = result.gain_code, result.offset_code
        timing = beam.timing

        # lock events
        if timing.state == TRACK and state == ACQUIRE:
            entries.append(len(bits))
        if timing.state == ACQUIRE and state == TRACK:
            exits.append(len(bits))
        state = timing.state

        if result.phase_error is not None and result.status["freq_lock"]:
            phase_errors[TRACK if result.status["phase_lock"] else ACQUIRE].append(
                result.phase_error)

        # frequency detector residuals and window closes
        if timing.state == PULL_IN and timing.stage1 is not None and timing.stage1[-1]:
            rho["all"].append(timing.stage1[1] >> 12)
            window_rho.append(timing.stage1[1] >> 12)
        if timing.fd_close is not None:
            rho["windows"] += 1
            rho["clean"] += int(timing.streak > 0)
            windows.append(window_rho)
            window_rho = []

        # lms error magnitude and the short average of the reacquisition test
        error = beam.posteq.error
        if error is not None:
            value = min(abs(error), 63)
            magnitude[state].append(value)
            average += value - (average >> AVERAGE_SHIFT)
            if jump is not None and jump <= t:
                jump_magnitude.append(value)
                average_trace.append((t, average))
        t += 1
        source += 1

    errors, counted, slips = float_rx.count_errors(case.bits, np.array(bits, dtype=np.int8),
                                                   SKIP)
    # thresholds in units of the phase error output, 2^-9 sample
    out = dict(point, errors=errors, counted=counted, slips=slips, entries=entries, exits=exits,
               track=fractions(phase_errors[TRACK], [4 * limit for limit in LIMITS]),
               track_count=len(phase_errors[TRACK]),
               acquire=fractions(phase_errors[ACQUIRE], [4 * limit for limit in LIMITS]),
               acquire_count=len(phase_errors[ACQUIRE]),
               clean_by_grid=clean_windows(windows),
               grid=fractions(rho["all"], [4 * limit for limit in LIMITS]),
               residuals=len(rho["all"]), windows=rho["windows"], clean=rho["clean"])
    out["magnitude_quarters"] = {name: float(4 * np.mean(magnitude[key])) if magnitude[key] else None
                                 for name, key in (("pull_in", PULL_IN), ("acquire", ACQUIRE),
                                                   ("track", TRACK))}
    if jump is not None:
        out["jump_quarters"] = float(4 * np.mean(jump_magnitude[40:240]))
        out["jump_average"] = [a for _, a in average_trace[:400]]
    track_values = np.array(magnitude[TRACK])
    if track_values.size > 200:
        # the short average over every locked stretch, without the restarts of the beam
        trace = []
        average = 0
        for value in track_values:
            average += int(value) - (average >> AVERAGE_SHIFT)
            trace.append(average)
        trace = np.array(trace[100:])
        out["locked_average_quarters"] = {"mean": float(np.mean(trace) / 4),
                                          "p99.9": float(np.percentile(trace, 99.9) / 4),
                                          "max": float(trace.max() / 4)}
    return out


def main():
    parser = argparse.ArgumentParser(description="lock detector of the bit-true timing loop "
                                                 "on the inner beam of the crosstalk channel")
    parser.add_argument("case", help="single-track channel parameter file (JSON)")
    parser.add_argument("--snr", type=float, nargs="+", default=[15.0, 16.0, 17.0, 21.0])
    parser.add_argument("--bits", type=int, default=60000)
    parser.add_argument("--timing", default="{}", help="JSON object of TIM_LOCK and TIM_TRACK "
                                                       "fields")
    parser.add_argument("--jump", type=int, help="cycle at which half a bit of input is dropped")
    parser.add_argument("--clean", action="store_true", help="also run without crosstalk")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", help="result file (JSON)")
    args = parser.parse_args()

    timing = json.loads(args.timing)
    points = [dict(case=args.case, snr=snr, bits=args.bits, xtalk=crosstalk, timing=timing,
                   jump=args.jump)
              for crosstalk in ((True, False) if args.clean else (True,)) for snr in args.snr]
    with Pool(min(args.jobs, 3)) as pool:
        results = pool.map(run_point, points, chunksize=1)

    for r in results:
        label = "crosstalk" if r["xtalk"] else "no crosstalk"
        print(f"{label:12s} snr {r['snr']:5.2f}  bits {r['counted']}  errors {r['errors']}  "
              f"slips {r['slips']}  entries {len(r['entries'])}  exits {len(r['exits'])}  "
              f"first track {r['entries'][0] if r['entries'] else None}")
        print(f"  track |e| < 1.0/1.125/1.25/1.33 sample: {r['track']}  ({r['track_count']})")
        print(f"  acquire |e|: {r['acquire']}  ({r['acquire_count']})")
        print(f"  pull-in |rho|: {r['grid']}  ({r['residuals']}), "
              f"clean windows {r['clean']} of {r['windows']}, by grid threshold "
              f"{r['clean_by_grid']}")
        print(f"  mean lms error magnitude, quarter LSB: {r['magnitude_quarters']}")
        if "locked_average_quarters" in r:
            print(f"  short average in track, quarter LSB: {r['locked_average_quarters']}")
        if "jump_quarters" in r:
            print(f"  after the jump, quarter LSB: {r['jump_quarters']:.1f}")
    if args.out:
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump(results, handle, indent=1)

if __name__ == "__main__":
    main()
