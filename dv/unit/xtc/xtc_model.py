#!/usr/bin/env python3
"""Expected outputs of the crosstalk canceller, cycle by cycle, from the bit-true model.

Stimulus lines:
  xtc_taps <T>  (first line, the TAPS parameter of the build)
  target <tap_a> <tap_b> <tap_c> <five_tap>
  c <flush> <subtract> <adapt> <mu_shift> <leak_shift> <skew0> <skew1>
    <write> <neighbour> <index> <value> <hold_defect> <hold_settle>
    <run0> <lock0> <settle0> <run1> <lock1> <settle1>
    <ref0_valid> <ref0_defect> <ref0_sample> <ref1_valid> <ref1_defect> <ref1_sample>
    <eq_valid> <eq_defect> <eq_sample> <tentative_valid> <tentative_bit> <adapt>
  (all on one line, fields as unsigned bit patterns)

Expected lines, one per cycle:
  <eq_valid> <eq_defect> <eq_sample> <tick> <error_valid> <error> <present0> <present1>
  <clear0> <clear1> <coef[0][0]> .. <coef[1][T-1]>
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from bittrue.common import signed  # noqa: E402
from bittrue.posteq import EqSample  # noqa: E402
from bittrue.xtc import ContractError, Neighbour, RefSample, TapWrite, Xtc, XtcCfg  # noqa: E402


def main(stimulus_path, expected_path):
    model = None
    taps, five_tap = (3, 4, 0), 0
    lines_out = []
    with open(stimulus_path) as stimulus:
        for number, line in enumerate(stimulus, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "xtc_taps" and len(fields) == 2 and model is None:
                try:
                    model = Xtc(int(fields[1]))
                except ValueError as error:
                    sys.exit(f"{stimulus_path}:{number}: {error}")
                continue
            if model is None:
                sys.exit(f"{stimulus_path}:{number}: the tap count must come first")
            if fields[0] == "target":
                a, b, c, five_tap = (int(v) for v in fields[1:5])
                taps = (a, b, c)
                continue
            if fields[0] != "c" or len(fields) != 32:
                sys.exit(f"{stimulus_path}:{number}: unparsed line")
            v = [int(x) for x in fields[1:]]
            cfg = XtcCfg(v[1], v[2], v[3], v[4], [v[5], v[6]])
            write = TapWrite(v[7], v[8], v[9], v[10])
            neighbours = [Neighbour(*v[13:16]), Neighbour(*v[16:19])]
            refs = [RefSample(*v[19:22]), RefSample(*v[22:25])]
            eq = EqSample(v[25], v[27], v[26])
            tentative = v[29] if v[28] else None
            try:
                out = model.step(flush=v[0], cfg=cfg, tap_write=write, hold_defect=v[11],
                                 hold_settle=v[12], neighbours=neighbours, refs=refs, eq=eq,
                                 tentative=tentative, taps=taps, five_tap=five_tap,
                                 adapt=v[30])
            except ContractError as error:
                sys.exit(f"{stimulus_path}:{number}: {error}")
            row = [out.eq.valid, out.eq.defect, signed(out.eq.sample, 8), out.tick,
                   out.error_valid, out.error] + out.present + out.clear
            row += [c for neighbour in out.coef for c in neighbour]
            lines_out.append(" ".join(str(x) for x in row))
    with open(expected_path, "w") as expected:
        expected.write("\n".join(lines_out) + "\n")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: xtc_model.py STIMULUS EXPECTED")
    main(sys.argv[1], sys.argv[2])
