#!/usr/bin/env python3
"""Bit-true reference of the Viterbi detector and soft-output unit.

Written from the detector unit specification. Reads a stimulus file of
strobes and writes the expected soft bits and tentative decisions.

Stimulus lines:
  cfg <tap_a> <tap_b> <tap_c> <five_tap> <min_run3> <llr_scale> <guard_pre> <guard_post>
  seg                  (start of a run after reset or flush)
  s <sample> <defect>  (one strobe)

Expected lines, per segment:
  seg
  b <k> <bit> <llr> <erasure> <defect>
  t <k> <bit>
  flips <count>
"""

import itertools
import sys

PATH_DEPTH = 48
WINDOW = 28
TENTATIVE_DEPTH = 8
REL_MAX = 255
ERR_CLIP = 63
LLR_MAX = 31


def allowed(bits, min_run):
    """Every run bounded on both sides has at least min_run bits."""
    runs = [len(list(group)) for _, group in itertools.groupby(bits)]
    return all(run >= min_run for run in runs[1:-1])


def to_bits(value, width):
    return tuple((value >> (width - 1 - i)) & 1 for i in range(width))


class Trellis:
    def __init__(self, min_run):
        run2_states = [v for v in range(16) if allowed(to_bits(v, 4), 2)]
        self.index = {v: i for i, v in enumerate(run2_states)}
        self.values = run2_states
        self.enabled = [allowed(to_bits(v, 4), min_run) for v in run2_states]
        # slots in increasing predecessor index, with the path enable
        self.slots = []
        for s in run2_states:
            slots = []
            for p in run2_states:
                z = (p << 2) | (s & 3)
                if (p & 3) == (s >> 2) and allowed(to_bits(z, 6), 2):
                    enabled = allowed(to_bits(z, 6), min_run) and self.enabled[self.index[s]]
                    slots.append((self.index[p], z, enabled))
            self.slots.append(slots)


def level(pattern, taps):
    bits = to_bits(pattern, 5)  # oldest first
    newest_first = bits[::-1]
    return 4 * sum(t * (2 * b - 1) for t, b in zip(taps, newest_first))


def branch_metric(sample, lv):
    m = min(abs(sample - lv), ERR_CLIP)
    return (m * m) // 8


def run_segment(cfg, strobes):
    tap_a, tap_b, tap_c, five_tap, min_run3, llr_scale, guard_pre, guard_post = cfg
    taps = (tap_a, tap_b, tap_c, tap_b, tap_a) if five_tap else (tap_a, tap_b, tap_b, tap_a, 0)
    min_run = 3 if min_run3 else 2
    trellis = Trellis(min_run)
    n_states = len(trellis.values)

    pm = [0] * n_states
    # survivors as lists, index 0 newest
    bits = [[0] * PATH_DEPTH for _ in range(n_states)]
    rels = [[REL_MAX] * PATH_DEPTH for _ in range(n_states)]
    soft = []
    tentative = []

    for j in range(len(strobes) // 2):
        y0 = strobes[2 * j][0]
        y1 = strobes[2 * j + 1][0]
        new_pm = list(pm)
        new_bits = [list(b) for b in bits]
        new_rels = [list(r) for r in rels]
        for s in range(n_states):
            cands = []
            for p, z, enabled in trellis.slots[s]:
                if not enabled:
                    continue
                bm4 = branch_metric(y0, level(z >> 1, taps)) + branch_metric(y1, level(z & 31, taps))
                cands.append((pm[p] + bm4, p))
            if not cands:
                continue
            # lowest metric, ties to the lowest slot (list order)
            win_metric, win_p = cands[0]
            for metric, p in cands[1:]:
                if metric < win_metric:
                    win_metric, win_p = metric, p
            new_pm[s] = win_metric
            v = trellis.values[s]
            nb = [v & 1, (v >> 1) & 1] + bits[win_p][:PATH_DEPTH - 2]
            nr = [REL_MAX, REL_MAX] + rels[win_p][:PATH_DEPTH - 2]
            for metric, p in cands:
                if p == win_p:
                    continue
                delta = min(metric - win_metric, REL_MAX)
                for n in range(2, WINDOW):
                    if bits[p][n - 2] != bits[win_p][n - 2]:
                        nr[n] = min(nr[n], delta)
            new_bits[s] = nb
            new_rels[s] = nr
        pm, bits, rels = new_pm, new_bits, new_rels

        # spread check of the width bound
        live = [pm[s] for s in range(n_states) if trellis.enabled[s]]
        assert max(live) - min(live) <= 3968, "path metric spread beyond the bound"

        best = min((pm[s], s) for s in range(n_states) if trellis.enabled[s])[1]
        if j >= TENTATIVE_DEPTH // 2:
            tentative.append((2 * j - 8, bits[best][TENTATIVE_DEPTH + 1]))
            tentative.append((2 * j - 7, bits[best][TENTATIVE_DEPTH]))
        if j >= PATH_DEPTH // 2 - 1:
            soft.append((2 * j - 46, bits[best][PATH_DEPTH - 1], rels[best][PATH_DEPTH - 1]))
            soft.append((2 * j - 45, bits[best][PATH_DEPTH - 2], rels[best][PATH_DEPTH - 2]))

    # guard, llr, erasure
    last, run, flips = 0, min_run, 0
    out = []
    defects = [d for _, d in strobes]
    for k, bit, rel in soft:
        if bit != last and run < min_run:
            bit, rel = last, 0
            flips += 1
        run = run + 1 if bit == last else 1
        last = bit
        mag = min(LLR_MAX, (rel * llr_scale) // 16)
        llr = -mag if bit else mag
        lo = max(0, k - guard_post)
        hi = min(len(defects) - 1, k + guard_pre)
        erasure = int(any(defects[lo:hi + 1]))
        if erasure:
            llr = 0
        out.append((k, bit, llr, erasure, defects[k]))
    return out, tentative, flips


def main():
    stim, expected = sys.argv[1], sys.argv[2]
    cfg = None
    segments = []
    with open(stim) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "cfg":
                cfg = tuple(int(x) for x in fields[1:9])
            elif fields[0] == "seg":
                segments.append([])
            elif fields[0] == "s":
                segments[-1].append((int(fields[1]), int(fields[2])))
            else:
                raise ValueError(f"unparsed stimulus line: {line!r}")
    if cfg is None or not segments:
        raise ValueError("stimulus without cfg or segment")
    with open(expected, "w") as handle:
        for strobes in segments:
            out, tentative, flips = run_segment(cfg, strobes)
            handle.write("seg\n")
            for k, bit, llr, erasure, defect in out:
                handle.write(f"b {k} {bit} {llr} {erasure} {defect}\n")
            for k, bit in tentative:
                handle.write(f"t {k} {bit}\n")
            handle.write(f"flips {flips}\n")


if __name__ == "__main__":
    main()
