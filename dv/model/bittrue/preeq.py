from collections import deque
from dataclasses import dataclass
from operator import mul

from .common import clamp, signed

TAPS = 33
LATENCY = 5
CUTOFF_RESET = 8
MODE_4X = 0
MODE_8X = 1


@dataclass
class Lanes:
    valid: int = 0
    defect: int = 0
    mode: int = MODE_4X
    sample0: int = 0
    sample1: int = 0


@dataclass
class PreeqOut:
    lanes: Lanes
    cutoff: int
    settle: int
    mode_flush: int
    bank: int
    mode: int
    swap_pending: int
    shadow: list
    active: list


def round_sample(accumulator):
    return clamp((accumulator + 128) >> 8, -512, 511)


class Preeq:
    def __init__(self):
        reset_bank = [256] + [0] * (TAPS - 1)
        self.banks = [list(reset_bank), list(reset_bank)]
        self.bank = 0
        self.mode = MODE_4X
        self.cutoff = CUTOFF_RESET
        self.history = [0] * (2 * TAPS)
        self.pipe = deque(Lanes() for _ in range(LATENCY))
        self.pipe_flush = deque(False for _ in range(LATENCY))
        self.swap_cycle = None
        self.swap_pending = 0
        self.swaps = []
        self.settle_end = None
        self.flush_cycles = set()
        self.cycle_count = 0

    def settling(self, t):
        # the latest swap with s + 5 <= t decides alone, even when it shortens the span
        while self.swaps and self.swaps[0][0] + LATENCY <= t:
            self.settle_end = self.swaps.pop(0)[1]
        return self.settle_end is not None and t <= self.settle_end

    def window(self, samples, mode):
        coef = self.banks[self.bank]
        history = samples + self.history
        if mode == MODE_4X:
            a1 = sum(map(mul, coef[:17], history))
            a0 = sum(map(mul, coef[:17], history[1:]))
            return round_sample(a0), round_sample(a1)
        a0 = sum(map(mul, coef[:TAPS], history))
        return round_sample(a0), 0

    def step(self, adc, defect=0, flush=0, afe_latency=24, settle_span=128, mode_req=MODE_4X,
             coef_write=None, swap=None):
        """One core cycle. adc is (lane 0, lane 1); coef_write is (index, value) or None;
        swap is the cutoff code of a request or None. Returns the outputs of this cycle."""
        t = self.cycle_count
        head = self.pipe[0]
        head_flushed = self.pipe_flush[0]
        lanes = head if not head_flushed else Lanes(mode=head.mode)
        out = PreeqOut(
            lanes=lanes, cutoff=self.cutoff,
            settle=int(self.settling(t)),
            mode_flush=int(t in self.flush_cycles), bank=self.bank, mode=self.mode,
            swap_pending=self.swap_pending,
            shadow=list(self.banks[1 - self.bank]), active=list(self.banks[self.bank]))

        # datapath slot of this cycle
        pair = [signed(adc[1], 8), signed(adc[0], 8)]
        sample0, sample1 = self.window(pair, self.mode)
        entry = Lanes(valid=1, defect=int(bool(defect)), mode=self.mode,
                      sample0=sample0, sample1=sample1)
        self.history = (pair + self.history)[:2 * TAPS]

        self.flush_cycles.discard(t)

        # span length is read in cycle s + 4
        for swap_entry in self.swaps:
            if swap_entry[0] + LATENCY - 1 == t:
                swap_entry[1] = t + settle_span

        # shadow write and swap request
        pending = self.swap_pending
        if coef_write is not None and not pending and 0 <= coef_write[0] < TAPS:
            self.banks[1 - self.bank][coef_write[0]] = signed(coef_write[1], 10)
        if swap is not None and not pending:
            delay = afe_latency if (swap & 15) != self.cutoff else 0
            self.cutoff = swap & 15
            self.swap_cycle = t + delay

        # swap takes effect at the end of cycle s - 1
        if self.swap_cycle == t:
            self.bank ^= 1
            changed = mode_req != self.mode
            self.mode = mode_req
            if changed:
                self.history = [0] * (2 * TAPS)
                self.flush_cycles.add(t + 1 + LATENCY)
            self.swaps.append([t + 1, None])
            self.swap_cycle = None
        self.swap_pending = int(self.swap_cycle is not None and self.swap_cycle >= t + 1)

        if flush:
            self.history = [0] * (2 * TAPS)
            for index in range(LATENCY):
                self.pipe_flush[index] = True
        self.pipe.popleft()
        self.pipe_flush.popleft()
        self.pipe.append(entry)
        self.pipe_flush.append(bool(flush))
        self.cycle_count += 1
        return out
