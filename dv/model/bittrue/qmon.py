from dataclasses import dataclass, field

from .common import signed

DONE_DELAY = 26
HIST_BINS = 64
HIST_MAX = (1 << 24) - 1
COUNT_MAX = (1 << 32) - 1
ROOT_BITS = 20
PRBS_SEED = 0x7E
FRAME_POSITION_MAX = 32


@dataclass
class Taps:
    phase_valid: int = 0
    phase_error: int = 0
    eq_valid: int = 0
    eq_sample: int = 0
    eq_defect: int = 0
    beat_valid: int = 0
    beat_data: int = 0
    beat_user: int = 0
    defect: int = 0


@dataclass
class QmonOut:
    busy: int
    done: int
    invalid: int
    jitter: int
    hist_count: int
    bits: int
    bit_errors: int
    error_events: int
    histogram: list = field(repr=False, default=None)


def prbs_step(state):
    return ((state << 1) & 0x7F) | (((state >> 6) ^ (state >> 5)) & 1)


def restoring_sqrt(value):
    remainder = 0
    root = 0
    for i in range(ROOT_BITS - 1, -1, -1):
        remainder = 4 * remainder + ((value >> (2 * i)) & 3)
        trial = 4 * root + 1
        if remainder >= trial:
            remainder -= trial
            root = 2 * root + 1
        else:
            root = 2 * root
    return root


def jitter_percent(square_sum, window_shift):
    scaled = square_sum << (16 - window_shift)
    root = restoring_sqrt(scaled)
    return (25 * root + 256) >> 9


def square(error):
    high = signed(error >> 6, 6)
    low = error & 63
    return 4096 * high * high + 128 * high * low + low * low


def histogram_bin(sample):
    return ((signed(sample, 8) + 128) >> 2) & 63


class Qmon:
    def __init__(self, num_beams=1):
        self.num_beams = num_beams
        self.cycle_count = 0
        self.last_select = 0
        self.registered = Taps()
        self.measuring = False
        self.busy = 0
        self.done = 0
        self.done_at = None
        self.window_shift = 0
        self._clear()

    def _clear(self):
        self.crossings = 0
        self.square_sum = 0
        self.invalid = 0
        self.jitter = 0
        self.histogram = [0] * HIST_BINS
        self.hist_pending = []
        self.positions = []
        self.aligned = False
        self.frame_position = 0
        self.prbs = PRBS_SEED
        self.repeat = 0
        self.gap = 8
        self.bits = 0
        self.bit_errors = 0
        self.error_events = 0

    def _check(self, data, erasure, first, pattern_en, sync_len, min_run3):
        if first:
            self.frame_position = 0
            self.prbs = PRBS_SEED
            self.repeat = 0
            self.gap = 8
            self.aligned = True
        if not self.aligned:
            return

        if self.frame_position >= min(sync_len, 32):
            if pattern_en and not erasure:
                self.bits = min(self.bits + 1, COUNT_MAX)
                if data != (self.prbs & 1):
                    self.bit_errors = min(self.bit_errors + 1, COUNT_MAX)
                    if self.gap == 8:
                        self.error_events = min(self.error_events + 1, COUNT_MAX)
                    self.gap = 0
                else:
                    self.gap = min(self.gap + 1, 8)
            self.repeat += 1
            if self.repeat == (3 if min_run3 else 2):
                self.repeat = 0
                self.prbs = prbs_step(self.prbs)
        self.frame_position = min(self.frame_position + 1, FRAME_POSITION_MAX)

    def step(self, start=0, select=0, window_shift=10, pattern_en=0, sync_len=32, min_run3=1,
             taps=(), hist_bin=0):
        """One core cycle. taps holds one Taps per built beam; returns the outputs of this cycle."""
        t = self.cycle_count
        if self.done_at is not None and t >= self.done_at:
            self.done = 1
            self.busy = 0
            self.jitter = jitter_percent(self.square_sum, self.window_shift)
            self.done_at = None
        out = QmonOut(self.busy, self.done, self.invalid, self.jitter,
                      self.histogram[hist_bin & 63], self.bits, self.bit_errors,
                      self.error_events, list(self.histogram))

        # histogram update two cycles after processing
        for entry in [e for e in self.hist_pending if e[0] == t]:
            self.histogram[entry[1]] = min(self.histogram[entry[1]] + 1, HIST_MAX)
        self.hist_pending = [e for e in self.hist_pending if e[0] > t]

        # two positions per cycle, counted from the next cycle
        for entry in [e for e in self.positions if e[0] == t]:
            self._check(*entry[1:], pattern_en, sync_len, min_run3)
        self.positions = [e for e in self.positions if e[0] > t]

        # taps registered in the previous cycle
        if self.measuring:
            tap = self.registered
            if tap.eq_valid:
                self.hist_pending.append((t + 1, histogram_bin(tap.eq_sample)))
            if tap.defect or (tap.eq_valid and tap.eq_defect):
                self.invalid = 1
            if tap.beat_valid:
                for i in range(16):
                    self.positions.append((t + 1 + i // 2, (tap.beat_data >> i) & 1,
                                           (tap.beat_data >> (112 + i)) & 1,
                                           i == 0 and tap.beat_user & 1))
            if tap.phase_valid:
                self.crossings += 1
                self.square_sum += square(tap.phase_error & 0xFFF)
                if self.crossings == 1 << self.window_shift:
                    self.measuring = False
                    self.done_at = t + DONE_DELAY

        # start clears everything, including work in flight
        if start or select != self.last_select:
            self._clear()
            self.window_shift = window_shift & 15
            self.measuring = True
            self.busy = 1
            self.done = 0
            self.done_at = None
        self.last_select = select

        taps = list(taps)
        self.registered = taps[select] if select < len(taps) else Taps()
        self.cycle_count += 1
        return out
