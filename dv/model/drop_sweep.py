#!/usr/bin/env python3
"""Dropout detection delay and holds of front-end control on the model channel."""

import argparse
import json
import math
import sys
from multiprocessing import Pool
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import channel  # noqa: E402
from bittrue.fe_ctrl import FeCtrl  # noqa: E402

SAMPLE_RATE = 1.2e9
LATENCY = 4
FIRST_DROPOUT = 3000
GAP = 1200


def front_end(case, mode, latency, code, sources=None):
    """Defect flag per wave line, behind the code latency, low-pass and quantizer of the testbench."""
    weight = 1.0 - math.exp(-2.0 * math.pi * 75e6 * 2 ** (code / 4) / SAMPLE_RATE)
    model = FeCtrl()
    gains = [128] * (latency + 1)
    offsets = [0] * (latency + 1)
    filtered = 0.0
    adc = (0, 0)
    defect = []
    for pair in case.samples.reshape(-1, 2):
        out = model.step(adc, mode=mode)
        defect.append(out.defect)
        if sources is not None:
            sources.append((out.dropout, out.offtrack))
        gains.append(out.gain_code)
        offsets.append(out.offset_code)
        gain = 10 ** ((gains[-latency - 1] - 128) * 26 / 256 / 20)
        values = []
        for value in pair:
            filtered += weight * (gain * value + 0.5 * offsets[-latency - 1] - filtered)
            rounded = filtered + 0.5 if filtered >= 0 else filtered - 0.5
            values.append(int(max(-128, min(127, math.trunc(rounded)))))
        adc = tuple(values)
    return defect


def line_after(case, bit):
    return math.ceil((case.bit0_time + bit * case.samples_per_bit) / 2.0)


def line_before(case, bit):
    return math.floor((case.bit0_time + bit * case.samples_per_bit - 1.0) / 2.0)


def run(job):
    mode, snr, seed, runs, depth, onset, phase, count, length, offset = job

    # the channel of the drop_edge tests of the top-level testbench
    starts = []
    position = FIRST_DROPOUT + phase
    items = []
    for _ in range(count):
        start = round(position, 3)
        starts.append((start, length))
        items.append({"type": "dropout", "start": start, "length": length, "depth": depth,
                      "onset": onset})
        position += length + GAP
    params = channel.ChannelParams.from_dict({
        "bits": int(position) + 200, "osr": 4 << mode, "frame_len": 1024, "snr_db": snr,
        "freq_offset": offset, "run_distribution": runs, "defects": items})
    params.seed = seed
    case = channel.synthesize(params)
    defect = front_end(case, mode, LATENCY, 8)
    cycles_per_bit = case.samples_per_bit / 2

    # delay: last low line from the full depth to the end of the full depth, plus one
    results = []
    for start, length in starts:
        full = line_after(case, start + onset)
        last = line_before(case, start + length - onset)
        low = [line for line in range(full, last + 1) if not defect[line]]
        delay = (low[-1] + 1 - full) if low else 0
        never = len(low) == last + 1 - full
        end = line_after(case, start + length)
        fall = next((line for line in range(last, len(defect)) if not defect[line]), len(defect))
        stop = line_after(case, start + length + GAP - 200)
        rises = [line for line in range(fall + 1, min(stop, len(defect)))
                 if defect[line] and not defect[line - 1]]
        results.append({"start": start, "length": length, "delay": delay, "never": never,
                        "end_bits": round((fall - end) / cycles_per_bit, 1),
                        "later": [round((line - end) / cycles_per_bit) for line in rises]})

    # holds before the first dropout, after lock
    lock = line_after(case, FIRST_DROPOUT - 1500)
    early = sum(1 for line in range(lock, line_after(case, FIRST_DROPOUT))
                if defect[line] and not defect[line - 1])
    return job, results, early


def level_step(job):
    """Holds after a 6 dB step of the signal alone, as in the level_drop tests."""
    mode, snr, seed, runs, gain_db = job
    step = 5000 if mode else 6000
    params = channel.ChannelParams.from_dict({
        "bits": step + 5000, "osr": 4 << mode, "snr_db": snr, "run_distribution": runs,
        "defects": [{"type": "drift", "start": step, "length": 1, "gain_db": gain_db,
                     "centre": 0.0}]})
    params.seed = seed
    case = channel.synthesize(params)
    sources = []
    defect = front_end(case, mode, LATENCY, 8, sources)
    first = line_after(case, step)
    cycles_per_bit = case.samples_per_bit / 2
    holds = []
    for line in range(first, len(defect)):
        if defect[line] and not defect[line - 1]:
            holds.append([line, line, 0, 0])
        if defect[line] and holds:
            holds[-1][1] = line
            holds[-1][2] |= sources[line][0]
            holds[-1][3] |= sources[line][1]
    spans = [(round((begin - first) / cycles_per_bit), round((end - first) / cycles_per_bit),
              "dropout" * drop + "offtrack" * track) for begin, end, drop, track in holds]
    count = 0
    last = None
    for begin, end, _ in spans:
        if last is None or begin - last > 100:
            count += 1
        last = end
    return job, count, spans


def main():
    global LATENCY
    parser = argparse.ArgumentParser()
    parser.add_argument("--modes", type=int, nargs="+", default=[0, 1])
    parser.add_argument("--snr", type=float, nargs="+", default=[20, 26, 32])
    parser.add_argument("--depths", type=float, nargs="+", default=[0.1])
    parser.add_argument("--onsets", type=float, nargs="+", default=[0.0])
    parser.add_argument("--phases", type=float, nargs="+", default=[0.0])
    parser.add_argument("--runs", nargs="+", default=["maxentropic", "uniform"])
    parser.add_argument("--seeds", type=int, nargs=2, default=[1, 4], metavar=("FIRST", "LAST"))
    parser.add_argument("--count", type=int, default=6)
    parser.add_argument("--length", type=int, default=200)
    parser.add_argument("--offsets", type=float, nargs="+", default=[0.0])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--latency", type=int, default=4)
    parser.add_argument("--out")
    parser.add_argument("--level-step", type=float,
                        help="sweep steps of the signal level of this many dB instead")
    args = parser.parse_args()
    LATENCY = args.latency
    if args.level_step is not None:
        jobs = [(mode, snr, seed, runs, args.level_step) for mode in args.modes
                for runs in args.runs for snr in args.snr
                for seed in range(args.seeds[0], args.seeds[1] + 1)]
        with Pool(args.jobs) as pool:
            for job, count, spans in pool.imap_unordered(level_step, jobs):
                mode, snr, seed, runs, _ = job
                print(f"{4 << mode}x {runs:11} {snr:g} dB seed {seed}: {count} holds {spans}",
                      flush=True)
        return
    jobs = [(mode, snr, seed, runs, depth, onset, phase, args.count, args.length, offset)
            for offset in args.offsets for mode in args.modes for runs in args.runs for snr in args.snr
            for depth in args.depths for onset in args.onsets for phase in args.phases
            for seed in range(args.seeds[0], args.seeds[1] + 1)]
    records = []
    with Pool(args.jobs) as pool:
        for job, results, early in pool.imap_unordered(run, jobs):
            mode, snr, seed, runs, depth, onset, phase = job[:7]
            offset = job[9]
            limit = 32 << mode
            worst = max(item["delay"] for item in results)
            never = sum(item["never"] for item in results)
            later = [item["later"] for item in results if item["later"]]
            ends = [item["end_bits"] for item in results]
            print(f"{4 << mode}x {runs:11} {snr:g} dB depth {depth:.2f} onset {onset:g} "
                  f"phase {phase:g} offset {offset:g} seed {seed}: worst delay {worst}/{limit}, never {never}, "
                  f"hold ends {min(ends)}..{max(ends)} bits after, later holds {later}, "
                  f"holds before {early}", flush=True)
            records.append({"mode": mode, "snr": snr, "seed": seed, "runs": runs,
                            "depth": depth, "onset": onset, "phase": phase, "offset": offset,
                            "results": results, "early": early})
    if args.out:
        Path(args.out).write_text(json.dumps(records, indent=1))


if __name__ == "__main__":
    main()
