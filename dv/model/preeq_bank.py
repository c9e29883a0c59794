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
    """Hamming-windowed sinc with its cutoff at cutoff times the bit rate and a DC gain of
    exactly 256 codes, taken up by the centre tap after rounding."""
    count = 17 if params.osr == 4 else 33
    position = np.arange(count) - (count - 1) / 2
    edge = cutoff / params.osr
    coefficients = 2 * edge * np.sinc(2 * edge * position) * np.hamming(count)
    codes = [int(round(value * 256 / coefficients.sum())) for value in coefficients]
    codes[count // 2] += 256 - sum(codes)
    return [code & 0x3FF for code in codes] + [0] * (TAPS - count)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="channel parameter file (JSON)")
    parser.add_argument("--out", required=True, help="bank file, one hex code per line")
    parser.add_argument("--seed", type=int, help="overrides the seed of the case")
    parser.add_argument("--lowpass", type=float,
                        help="writes a windowed-sinc low-pass with this cutoff in bit rates")
    args = parser.parse_args()
    params = channel.load_params(args.case)
    if args.seed is not None:
        params = replace(params, seed=args.seed)
    codes = lowpass_codes(params, args.lowpass) if args.lowpass else bank_codes(params)
    Path(args.out).write_text("".join(f"{code:03x}\n" for code in codes))


if __name__ == "__main__":
    main()
