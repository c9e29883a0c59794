#!/usr/bin/env python3
import argparse
import json
import math
from dataclasses import replace

import numpy as np

import afe_loop
import channel
import float_rx

SKIP = 4000


def bittrue_point(params, writes):
    case = channel.synthesize(params)
    all_writes = afe_loop.idle_writes([(0x0C0, sync_register(params.sync_pattern))], 1)
    for cycle, items in writes.items():
        all_writes.setdefault(cycle, []).extend(items)
    all_writes.update(afe_loop.preeq_writes(params, 40))
    _, beats, _ = afe_loop.run(case, all_writes)
    received = afe_loop.stream_bits(beats)

    # a false sync at low SNR can open the stream off the marks, so a later stretch of it is
    # placed by correlation over the whole transmitted sequence
    probe = received[SKIP:SKIP + 2000]
    correlation = np.correlate(2.0 * case.bits - 1.0, 2.0 * probe - 1.0, "valid")
    start = int(np.argmax(correlation)) - SKIP
    sent = case.bits[start:] if start >= 0 else np.concatenate((np.zeros(-start, int), case.bits))
    errors, total, slips = float_rx.count_errors(sent, received, SKIP)
    return {"snr_db": params.snr_db, "errors": errors, "bits": total,
            "ber": errors / total if total else float("nan"), "slips": slips}


def sync_register(pattern):
    if len(pattern) > 32:
        raise ValueError("sync mark longer than 32 bits")
    return int(pattern, 2)


def snr_at(points, target=1e-3):
    """SNR where the BER crosses the target, interpolated in log BER."""
    points = sorted((p["snr_db"], p["ber"]) for p in points if p["ber"] > 0)
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= target >= b1:
            return s0 + (math.log10(b0) - math.log10(target)) / (math.log10(b0) - math.log10(b1)) * (s1 - s0)
    return None


def main():
    parser = argparse.ArgumentParser(description="BER of the floating-point and bit-true receivers")
    parser.add_argument("case", help="channel parameter file (JSON)")
    parser.add_argument("--snr", type=float, nargs="+", required=True)
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--write", action="append", default=[], metavar="ADDR=DATA",
                        help="register write before the run, hex, may repeat")
    args = parser.parse_args()
    params = channel.load_params(args.case)
    writes = {4 + i: [tuple(int(v, 16) for v in item.split("="))] for i, item in enumerate(args.write)}

    results = {"float": [], "bittrue": []}
    for snr in args.snr:
        point_params = replace(params, snr_db=snr, bits=args.bits)
        results["float"].append(float_rx.ber_point(point_params, float_rx.ReceiverParams()))
        results["bittrue"].append(bittrue_point(point_params, writes))
        for name in results:
            point = results[name][-1]
            print(f"{name:8s} snr {snr:5.2f} dB  ber {point['ber']:.3e}  errors {point['errors']}  "
                  f"bits {point['bits']}  slips {point['slips']}")
    crossing = {name: snr_at(points) for name, points in results.items()}
    print(json.dumps({"snr_at_1e-3": crossing}))
    if all(value is not None for value in crossing.values()):
        print(f"gap {crossing['bittrue'] - crossing['float']:.2f} dB")


if __name__ == "__main__":
    main()
