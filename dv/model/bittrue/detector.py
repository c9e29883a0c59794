from dataclasses import dataclass

from .common import signed

PATH_DEPTH = 48
PIPE_DEPTH = 15
DETECT_LATENCY = 64
ERR_CLIP = 63
BM_SHIFT = 3
REL_MAX = 255
SOVA_WR = 28
TENTATIVE_DEPTH = 8
OUTPUT_DELAY = 2


@dataclass
class Target:
    tap_a: int = 3
    tap_b: int = 4
    tap_c: int = 0
    five_tap: int = 0
    min_run3: int = 1

    @property
    def taps(self):
        if self.five_tap:
            return (self.tap_a, self.tap_b, self.tap_c, self.tap_b, self.tap_a)
        return (self.tap_a, self.tap_b, self.tap_b, self.tap_a, 0)

    @property
    def min_run(self):
        return 3 if self.min_run3 else 2


@dataclass
class SovaCfg:
    llr_scale: int = 2
    guard_pre: int = 16
    guard_post: int = 8
    fade_rise: int = 10
    fade_level: int = 28


@dataclass
class SoftBit:
    bit: int
    llr: int
    erasure: int
    defect: int
    reliability: int = 0


def runs_ok(word, width, min_run):
    """True when every run bounded on both sides has at least min_run bits."""
    bits = [(word >> (width - 1 - i)) & 1 for i in range(width)]
    runs = []
    length = 1
    for i in range(1, width):
        if bits[i] == bits[i - 1]:
            length += 1
        else:
            runs.append(length)
            length = 1
    runs.append(length)
    return all(run >= min_run for run in runs[1:-1])


def level(branch, taps):
    return 4 * sum(tap * (2 * ((branch >> i) & 1) - 1) for i, tap in enumerate(taps))


def branch_metric(sample, target_level):
    error = min(abs(sample - target_level), ERR_CLIP)
    return (error * error) >> BM_SHIFT


class Trellis:
    def __init__(self, target):
        self.min_run = target.min_run
        self.taps = target.taps
        all_states = [s for s in range(16) if runs_ok(s, 4, 2)]
        self.states = all_states
        self.enabled = [runs_ok(s, 4, self.min_run) for s in all_states]
        self.slots = []
        for s in all_states:
            predecessors = [i for i, p in enumerate(all_states) if (p & 3) == (s >> 2)]
            slots = []
            for i in predecessors:
                z = 4 * all_states[i] + (s & 3)
                enabled = self.enabled[i] and runs_ok(z, 6, self.min_run)
                slots.append((i, z, enabled))
            self.slots.append(slots)
        self.levels = [level(branch, self.taps) for branch in range(32)]

        # enabled states with their enabled slots, the slot number kept for the tie-break
        self.survivors = []
        for index, state in enumerate(all_states):
            if self.enabled[index]:
                slots = [(slot, pred, self.levels[z >> 1], self.levels[z & 31])
                         for slot, (pred, z, enabled) in enumerate(self.slots[index]) if enabled]
                self.survivors.append((index, [state & 1, (state >> 1) & 1], slots))
        self.distinct_levels = sorted(set(self.levels))


# a beam builds a new detector in every flush cycle, so the trellis of each target is built once
_trellises = {}


def trellis_for(target):
    key = (target.min_run, target.taps)
    trellis = _trellises.get(key)
    if trellis is None:
        trellis = _trellises[key] = Trellis(target)
    return trellis


class Detector:
    """Strobe-level model of the Viterbi detector and the soft-output unit."""

    def __init__(self, target=None, cfg=None):
        self.target = target or Target()
        self.cfg = cfg or SovaCfg()
        self.trellis = trellis_for(self.target)
        self.clear()

    def clear(self):
        count = len(self.trellis.states)
        self.metric = [0] * count
        self.bits = [[0] * PATH_DEPTH for _ in range(count)]
        self.rel = [[REL_MAX] * PATH_DEPTH for _ in range(count)]
        self.samples = []
        self.defects = []
        self.unreliable = []
        self.raw = []
        self.tentative = []
        self.guard_last = 0
        self.guard_run = None
        self.out = []

    def acs(self, y0, y1):
        trellis = self.trellis
        metric_old = self.metric
        bits_old = self.bits
        rel_old = self.rel
        new_metric = list(metric_old)
        metrics0 = {value: branch_metric(y0, value) for value in trellis.distinct_levels}
        metrics1 = {value: branch_metric(y1, value) for value in trellis.distinct_levels}
        updates = []
        for index, head, slots in trellis.survivors:
            candidates = [(metric_old[pred] + metrics0[high] + metrics1[low], slot, pred)
                          for slot, pred, high, low in slots]
            metric, _, pred = min(candidates)
            new_metric[index] = metric
            source_bits = bits_old[pred]
            bits = head + source_bits[:PATH_DEPTH - 2]
            rel = [REL_MAX, REL_MAX] + rel_old[pred][:PATH_DEPTH - 2]
            for other_metric, _, other_pred in candidates:
                if other_pred == pred:
                    continue
                delta = min(other_metric - metric, REL_MAX)
                rel[2:SOVA_WR] = [delta if other != own and delta < value else value
                                  for other, own, value in zip(bits_old[other_pred],
                                                               source_bits, rel[2:SOVA_WR])]
            updates.append((index, bits, rel))
        for index, bits, rel in updates:
            bits_old[index] = bits
            rel_old[index] = rel
        self.metric = new_metric

        best = None
        for index, _, _ in trellis.survivors:
            if best is None or new_metric[index] < new_metric[best]:
                best = index
        return best

    def push(self, sample, defect=0, reacquire=0):
        """One strobe; returns nothing, results accumulate in raw and tentative. reacquire is
        reacquire_i in the cycle of the strobe."""
        self.samples.append(signed(sample, 8))
        self.defects.append(int(bool(defect)))
        self.unreliable.append(int(bool(defect or reacquire)))
        n = len(self.samples)
        if n % 2:
            return
        step = n // 2 - 1
        best = self.acs(self.samples[-2], self.samples[-1])
        bits = self.bits[best]
        rel = self.rel[best]
        if step >= 4:
            self.tentative.append(bits[9])
            self.tentative.append(bits[8])
        if step >= 23:
            self.raw.append((bits[47], rel[47]))
            self.raw.append((bits[46], rel[46]))

    def guard(self, bit, rel):
        short = self.guard_run is not None and self.guard_run < self.target.min_run
        if bit != self.guard_last and short:
            bit = self.guard_last
            rel = 0
        if bit != self.guard_last:
            self.guard_run = 1
        elif self.guard_run is not None:
            self.guard_run += 1
        self.guard_last = bit
        return bit, rel

    def soft_bits(self):
        """Bits whose strobe k + L has arrived, after guard, LLR scaling and erasure."""
        cfg = self.cfg
        received = len(self.samples)
        while len(self.out) < len(self.raw) and len(self.out) + DETECT_LATENCY < received:
            k = len(self.out)
            bit, rel = self.guard(*self.raw[k])
            magnitude = min(31, (rel * cfg.llr_scale) >> 4)
            llr = -magnitude if bit else magnitude
            low = max(0, k - cfg.guard_post)
            erased = any(self.unreliable[low:k + cfg.guard_pre + 1])
            if erased:
                llr = 0
            self.out.append(SoftBit(bit=bit, llr=llr, erasure=int(erased),
                                    defect=self.defects[k], reliability=rel))
        return self.out


def detect(samples, defects=None, target=None, cfg=None, reacquire=None):
    """Runs a strobe sequence since a flush; returns soft bits and tentative decisions."""
    detector = Detector(target, cfg)
    defects = defects if defects is not None else [0] * len(samples)
    reacquire = reacquire if reacquire is not None else [0] * len(samples)
    for sample, defect, flag in zip(samples, defects, reacquire):
        detector.push(sample, defect, flag)
    return detector.soft_bits(), list(detector.tentative)


def detect_cycles(cycles, target=None, cfg=None):
    """Cycle-level wrapper. cycles is a list of (valid, sample, defect, flush) per cycle, with
    reacquire_i as an optional fifth field. Returns {cycle: SoftBit} for bit_o and {cycle: bit} for tentative_o."""
    detector = Detector(target, cfg)
    arrival = []
    bit_out = {}
    tentative_out = {}
    emitted = 0
    tentative_emitted = 0
    for t, (valid, sample, defect, flush, *reacquire) in enumerate(cycles):
        if flush:
            # results scheduled for this cycle stay visible, later ones are dropped
            for c in [c for c in bit_out if c > t]:
                del bit_out[c]
            for c in [c for c in tentative_out if c > t]:
                del tentative_out[c]
            detector.clear()
            arrival = []
            emitted = 0
            tentative_emitted = 0
            continue
        if not valid:
            continue
        arrival.append(t)
        detector.push(sample, defect, reacquire[0] if reacquire else 0)
        n = len(arrival)
        if n % 2 == 0:
            while tentative_emitted < len(detector.tentative):
                k = tentative_emitted
                if k % 2 == 0:
                    tentative_out[arrival[k + 9] + 12] = detector.tentative[k]
                else:
                    tentative_out[arrival[k + 8] + 13] = detector.tentative[k]
                tentative_emitted += 1
        if n > DETECT_LATENCY:
            bits = detector.soft_bits()
            while emitted < len(bits):
                bit_out[arrival[emitted + DETECT_LATENCY] + OUTPUT_DELAY] = bits[emitted]
                emitted += 1
    return bit_out, tentative_out
