#!/usr/bin/env python3
"""Writes the pre-equalizer bank that the floating-point receiver designs for a channel case."""

import argparse
from dataclasses import replace
from pathlib import Path

import numpy as np

import channel
import float_rx

TAPS = 33


def bank_codes(params):
    coefficients = float_rx.design_preeq(params, float_rx.ReceiverParams())
    codes = [int(round(value * 256)) for value in coefficients]
    if any(not -512 <= code <= 511 for code in codes):
        raise ValueError(f"coefficient outside the 10-bit range: {codes}")
    return [code & 0x3FF for code in codes] + [0] * (TAPS - len(codes))


def sinc_codes(osr, cutoff):
    """Hamming-windowed sinc with its cutoff in units of the bit rate, scaled to a DC gain of one."""
    count = 17 if osr == 4 else 33
    middle = (count - 1) // 2
    offsets = np.arange(count) - middle
    width = 2.0 * cutoff / osr
    taps = width * np.sinc(width * offsets) * np.hamming(count)
    codes = np.round(taps / taps.sum() * 256).astype(int)

    # the rounding error goes to the centre tap so that the codes sum to exactly 256
    codes[middle] += 256 - int(codes.sum())
    return [int(code) & 0x3FF for code in codes] + [0] * (TAPS - count)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="channel parameter file (JSON)")
    parser.add_argument("--out", required=True, help="bank file, one hex code per line")
    parser.add_argument("--seed", type=int, help="overrides the seed of the case")
    parser.add_argument("--sinc", type=float,
                        help="writes a windowed sinc with this cutoff, in units of the bit rate, "
                             "instead of the designed bank")
    args = parser.parse_args()
    params = channel.load_params(args.case)
    if args.seed is not None:
        params = replace(params, seed=args.seed)
    codes = sinc_codes(params.osr, args.sinc) if args.sinc else bank_codes(params)
    Path(args.out).write_text("".join(f"{code:03x}\n" for code in codes))


if __name__ == "__main__":
    main()
