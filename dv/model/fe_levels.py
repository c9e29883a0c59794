#!/usr/bin/env python3
"""Smoothed level of front-end control on the model channel, for the off-track table."""

import argparse
import math
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import channel  # noqa: E402
from bittrue.fe_ctrl import FeCfg, FeCtrl  # noqa: E402

LEVELS = {"good": 1.0, "minus6db": 10 ** (-6 / 20), "forty": 0.4}
SAMPLE_RATE = 1.2e9


def measure(job):
    mode, snr, seed, level, runs, code, latency, bits, settle = job
    factor = LEVELS[level]
    defects = []
    if factor != 1.0:
        defects = [{"type": "drift", "start": 0, "length": 0,
                    "gain_db": 20 * math.log10(factor), "centre": 0.0}]
    params = channel.ChannelParams(bits=bits, seed=seed, osr=4 << mode, snr_db=snr,
                                   defects=defects, run_distribution=runs)
    case = channel.synthesize(params)

    # front end of the testbench: code latency, gain, offset, one-pole low-pass, quantizer
    weight = 1.0 - math.exp(-2.0 * math.pi * 75e6 * 2 ** (code / 4) / SAMPLE_RATE)
    model = FeCtrl()
    cfg = FeCfg(defect_mask=0)
    gains = [128] * latency
    offsets = [0] * latency
    filtered = 0.0
    start = case.bit_cycle(settle)
    levels = []
    for cycle, pair in enumerate(case.samples.reshape(-1, 2)):
        gain = 10 ** ((gains[0] - 128) * 26 / 256 / 20)
        offset = 0.5 * (offsets[0] - 256 if offsets[0] > 127 else offsets[0])
        adc = []
        for value in pair:
            filtered += weight * (gain * value + offset - filtered)
            rounded = filtered + 0.5 if filtered >= 0 else filtered - 0.5
            adc.append(int(max(-128, min(127, math.trunc(rounded)))))
        out = model.step(adc, cfg=cfg, mode=mode)
        gains = gains[1:] + [out.gain_code]
        offsets = offsets[1:] + [out.offset_code]
        if cycle >= start:
            levels.append(model.track_avg >> 12)
    levels = np.array(levels)
    return level, int(levels.min()), int(levels.max()), float(levels.mean())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", default="maxentropic", choices=["maxentropic", "uniform"])
    parser.add_argument("--code", type=int, default=8)
    parser.add_argument("--latency", type=int, default=4)
    parser.add_argument("--bits", type=int, default=20000)
    parser.add_argument("--settle", type=int, default=4000)
    parser.add_argument("--seeds", type=int, nargs="+", default=list(range(1, 9)))
    parser.add_argument("--snr", type=float, nargs="+", default=[20, 23, 26, 29, 32])
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    jobs = [(mode, snr, seed, level, args.runs, args.code, args.latency, args.bits, args.settle)
            for mode in (0, 1) for snr in args.snr for seed in args.seeds for level in LEVELS]
    with Pool(args.jobs) as pool:
        results = pool.map(measure, jobs)
    print("track     lowest  highest  means")
    for level in LEVELS:
        rows = [row for row in results if row[0] == level]
        means = [row[3] for row in rows]
        print(f"{level:9} {min(r[1] for r in rows):6} {max(r[2] for r in rows):8}  "
              f"{min(means):.1f} to {max(means):.1f}")


if __name__ == "__main__":
    main()
