#!/usr/bin/env python3
"""Dropout holds of front-end control after a step of the signal level on the model channel."""

import argparse
import math
import sys
from multiprocessing import Pool
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import channel  # noqa: E402
from bittrue.fe_ctrl import FeCtrl  # noqa: E402

SAMPLE_RATE = 1.2e9
MERGE_BITS = 100


def holds_after_step(job):
    mode, snr, seed, runs, gain_db, latency, code = job
    step = 5000 if mode else 6000
    params = channel.ChannelParams(bits=step + 5000, seed=seed, snr_db=snr, osr=4 << mode,
                                   run_distribution=runs,
                                   defects=[{"type": "drift", "start": step, "length": 1,
                                             "gain_db": gain_db, "centre": 0.0}])
    case = channel.synthesize(params)

    # front end of the testbench: code latency, gain, offset, one-pole low-pass, quantizer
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
        gains.append(out.gain_code)
        offsets.append(out.offset_code)
        gain = 10 ** ((gains[-latency - 1] - 128) * 26 / 256 / 20)
        values = []
        for value in pair:
            filtered += weight * (gain * value + 0.5 * offsets[-latency - 1] - filtered)
            rounded = filtered + 0.5 if filtered >= 0 else filtered - 0.5
            values.append(int(max(-128, min(127, math.trunc(rounded)))))
        adc = tuple(values)

    # spans in bits from the step; a hold within MERGE_BITS of the one before joins it
    first = int(case.bit_cycle(step))
    bit_cycles = case.samples_per_bit / 2
    spans = []
    start = None
    for t in range(first, len(defect)):
        if defect[t] and not defect[t - 1]:
            start = t
        if not defect[t] and defect[t - 1] and start is not None:
            spans.append((round((start - first) / bit_cycles), round((t - first) / bit_cycles)))
    holds = 0
    end = None
    for begin, finish in spans:
        if end is None or begin - end > MERGE_BITS:
            holds += 1
        end = finish
    return job, holds, spans


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gain-db", type=float, default=-6.0)
    parser.add_argument("--snr", type=float, nargs="+", default=[20])
    parser.add_argument("--seeds", type=int, nargs=2, default=[1, 60], metavar=("FIRST", "LAST"))
    parser.add_argument("--latency", type=int, default=16)
    parser.add_argument("--code", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    jobs = [(mode, snr, seed, runs, args.gain_db, args.latency, args.code)
            for mode in (0, 1) for runs in ("maxentropic", "uniform") for snr in args.snr
            for seed in range(args.seeds[0], args.seeds[1] + 1)]
    repeated = {}
    with Pool(args.jobs) as pool:
        for job, holds, spans in pool.imap(holds_after_step, jobs):
            key = (job[0], job[3], job[1])
            repeated.setdefault(key, 0)
            if holds > 1:
                repeated[key] += 1
                print(f"{4 << job[0]}x {job[3]} {job[1]:g} dB seed {job[2]}: {holds} holds, "
                      f"spans {spans}", flush=True)
    runs_each = args.seeds[1] - args.seeds[0] + 1
    print(f"step {args.gain_db:+g} dB, code latency {args.latency}, seeds {args.seeds[0]} to "
          f"{args.seeds[1]}")
    for (mode, runs, snr), count in repeated.items():
        print(f"{4 << mode}x {runs:11} {snr:g} dB: {count} of {runs_each} with repeated holds")


if __name__ == "__main__":
    main()
