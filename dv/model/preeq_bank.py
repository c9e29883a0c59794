#!/usr/bin/env python3
"""Writes the pre-equalizer bank that the floating-point receiver designs for a channel case."""

import argparse
from dataclasses import replace
from pathlib import Path

import numpy as np

import channel
import float_rx

TAPS = 33
UNITY = 256


def bank_codes(params):
    coefficients = float_rx.design_preeq(params, float_rx.ReceiverParams())
    codes = [int(round(value * 256)) for value in coefficients]
    if any(not -512 <= code <= 511 for code in codes):
        raise ValueError(f"coefficient outside the 10-bit range: {codes}")
    return [code & 0x3FF for code in codes] + [0] * (TAPS - len(codes))


def lowpass_codes(osr, cutoff):
    """Hamming-windowed sinc of 17 taps at 4x and 33 at 8x, cutoff in units of the bit rate.
    The centre code takes the rounding remainder, so the codes sum to unity gain at DC."""
    count = 17 if osr == 4 else 33
    centre = count // 2
    band = 2.0 * cutoff / osr
    n = np.arange(count)
    taps = band * np.sinc(band * (n - centre)) * np.hamming(count)
    codes = [int(round(value)) for value in taps / taps.sum() * UNITY]
    codes[centre] += UNITY - sum(codes)
    return [code & 0x3FF for code in codes] + [0] * (TAPS - count)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="channel parameter file (JSON)")
    parser.add_argument("--out", required=True, help="bank file, one hex code per line")
    parser.add_argument("--seed", type=int, help="overrides the seed of the case")
    parser.add_argument("--lowpass", type=float,
                        help="windowed-sinc low-pass with this cutoff in units of the bit rate "
                             "instead of the receiver's design")
    args = parser.parse_args()
    params = channel.load_params(args.case)
    if args.seed is not None:
        params = replace(params, seed=args.seed)
    if args.lowpass is not None:
        codes = lowpass_codes(params.osr, args.lowpass)
    else:
        codes = bank_codes(params)
    Path(args.out).write_text("".join(f"{code:03x}\n" for code in codes))


if __name__ == "__main__":
    main()
