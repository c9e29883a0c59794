#!/usr/bin/env python3
"""Cycle-level expectations of the post-equalizer and detector closed through the tentative
decisions, from the bit-true models chained as the beam datapath specification connects them."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bittrue.beam import DetectorCycles  # noqa: E402
from bittrue.detector import SovaCfg, Target  # noqa: E402
from bittrue.posteq import LmsCfg, Posteq  # noqa: E402


def main(stim_path, exp_path):
    target = None
    sova = None
    lms = None
    cycles = []
    with open(stim_path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "cfg":
                a, b, c, five, run3, scale, pre, post = (int(v) for v in fields[1:9])
                target = Target(a, b, c, five, run3)
                sova = SovaCfg(scale, pre, post)
            elif fields[0] == "lms":
                enable, mu_shift, leak_shift = (int(v) for v in fields[1:4])
                lms = LmsCfg(lms_en=enable, mu_shift=mu_shift, leak_shift=leak_shift)
            elif fields[0] == "c":
                values = [int(v) for v in fields[1:5]]
                cycles.append(tuple(values + [0] * (4 - len(values))))
    if target is None or lms is None or not cycles:
        raise SystemExit(f"{stim_path}: no cfg, lms or cycle lines")

    posteq = Posteq()
    detector = DetectorCycles()
    with open(exp_path, "w") as out:
        for t, (valid, sample, defect, flush) in enumerate(cycles):
            strobe = (sample, defect) if valid else None
            eq, _ = posteq.step(strobe=strobe, tentative=detector.tentative(t), flush=flush,
                                cfg=lms, taps=(target.tap_a, target.tap_b, target.tap_c),
                                five_tap=target.five_tap)
            soft_bit, _ = detector.step(t, eq, flush, target, sova)
            if soft_bit is None:
                out.write(f"e {t} {eq.valid} {eq.sample} 0 0 0\n")
            else:
                out.write(f"e {t} {eq.valid} {eq.sample} 1 {soft_bit.bit} {soft_bit.llr}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
