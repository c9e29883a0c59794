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


def lowpass_codes(params, cutoff):
    """Hamming-windowed sinc of 17 taps at 4x or 33 at 8x, cutoff in units of the bit rate.

    The rounding residue goes to the centre tap, so that the DC gain is exactly 256."""
    count = 17 if params.osr == 4 else 33
    fc = cutoff / params.osr
    n = np.arange(count) - (count - 1) / 2
    taps = 2 * fc * np.sinc(2 * fc * n) * np.hamming(count)
    codes = [int(round(value)) for value in taps / taps.sum() * 256]
    codes[count // 2] += 256 - sum(codes)
    if any(not -512 <= code <= 511 for code in codes):
        raise ValueError(f"coefficient outside the 10-bit range: {codes}")
    return [code & 0x3FF for code in codes] + [0] * (TAPS - count)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="channel parameter file (JSON)")
    parser.add_argument("--out", required=True, help="bank file, one hex code per line")
    parser.add_argument("--seed", type=int, help="overrides the seed of the case")
    parser.add_argument("--lowpass", type=float,
                        help="windowed-sinc low-pass at this cutoff, in units of the bit rate")
    args = parser.parse_args()
    params = channel.load_params(args.case)
    if args.seed is not None:
        params = replace(params, seed=args.seed)
    codes = lowpass_codes(params, args.lowpass) if args.lowpass else bank_codes(params)
    Path(args.out).write_text("".join(f"{code:03x}\n" for code in codes))


if __name__ == "__main__":
    main()
