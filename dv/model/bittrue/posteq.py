from collections import deque
from dataclasses import dataclass, field

from .common import clamp, signed

TAPS = 11
FIFO_DEPTH = 32
FIFO_DEPTH_XTC = 64
FILTER_LATENCY = 8
ERROR_LATENCY = 4
SNAP_PERIOD = 128


def default_init():
    return [0x4000 if i == 5 else 0 for i in range(TAPS)]


@dataclass
class LmsCfg:
    lms_en: int = 1
    mu_shift: int = 4
    leak_shift: int = 20
    coef_init: list = field(default_factory=default_init)


@dataclass
class EqSample:
    valid: int = 0
    sample: int = 0
    defect: int = 0


def target_level(bit, previous, taps, five_tap):
    """previous holds b_{k-1} .. b_{k-4}."""
    s = [2 * b - 1 for b in [bit] + list(previous)]
    a, b, c = taps
    if five_tap:
        return 4 * (a * (s[0] + s[4]) + b * (s[1] + s[3]) + c * s[2])
    return 4 * (a * (s[0] + s[3]) + b * (s[1] + s[2]))


class Posteq:
    def __init__(self, external_error=False):
        self.external_error = external_error
        self.fifo_depth = FIFO_DEPTH_XTC if external_error else FIFO_DEPTH
        self.acc = [0] * TAPS
        self.init = True
        self.coef_source = None
        self.coef_cache = None
        self.reset_datapath()
        self.snap_new = [0] * TAPS
        self.snap_old = [0] * TAPS
        self.leak = [0] * TAPS

    def reset_datapath(self):
        self.window = [0] * TAPS
        self.filter_pipe = deque([None] * (FILTER_LATENCY - 1))
        self.eq = EqSample()
        self.fifo = deque()
        self.bits = [0] * 4
        self.error_window = [0] * TAPS
        self.error_pipe = deque([None] * ERROR_LATENCY)
        self.hold_q = 0
        self.snap_count = 0
        self.error_paired = None
        self.error_out = None

    def coefficients(self):
        if self.acc != self.coef_source:
            self.coef_source = list(self.acc)
            self.coef_cache = [signed(a >> 16, 16) for a in self.acc]
        return list(self.coef_cache)

    def step(self, strobe=None, tentative=None, hold_defect=0, hold_settle=0, flush=0,
             cfg=None, taps=(3, 4, 0), five_tap=0, error=None, adapt=1):
        """One cycle. strobe is (sample, defect) or None, tentative a bit or None, error the
        value of error_i when valid, else None, and adapt the adapt_i level of the beam. A
        post-equalizer built with an external error pairs error_i with its stored samples and
        ignores tentative. Returns eq_o and coef_o of this cycle."""
        cfg = cfg or LmsCfg()
        out = EqSample(self.eq.valid, self.eq.sample, self.eq.defect)
        coef = self.coefficients()

        # error_o of this cycle, two cycles after the decision that formed it
        self.error = self.error_out

        if flush:
            self.leak = [a >> cfg.leak_shift if cfg.leak_shift else 0 for a in self.acc]
            self.acc = [signed(c, 16) << 16 for c in cfg.coef_init]
            self.snap_new = [signed(c, 16) for c in cfg.coef_init]
            self.snap_old = list(self.snap_new)
            self.reset_datapath()
            self.eq = EqSample()
            self.init = False
            return out, coef

        # filter: F2 takes the coefficients of the cycle after the strobe
        head = self.filter_pipe.popleft()
        if head is not None and head[0] == "f1":
            window, defect = head[1], head[2]
            total = sum(c * x for c, x in zip(coef, window))
            head = ("f2", clamp((total + 8192) >> 14, -128, 127), defect, window[0])
        self.filter_pipe.appendleft(head)
        finished = self.filter_pipe.pop()
        if strobe is not None:
            sample = signed(strobe[0], 10)
            self.window = [sample] + self.window[:TAPS - 1]
            self.filter_pipe.appendleft(("f1", list(self.window), int(bool(strobe[1]))))
        else:
            self.filter_pipe.appendleft(None)

        # error pipeline, E4 result applied in this cycle
        e4 = self.error_pipe.pop()
        read = None
        if self.external_error:
            if error is not None and self.fifo:
                sample_k, _, defect_k = self.fifo.popleft()
                self.error_window = [sample_k] + self.error_window[:TAPS - 1]
                read = (error, list(self.error_window), defect_k)
        elif tentative is not None and self.fifo:
            sample_k, y_k, defect_k = self.fifo.popleft()
            level = target_level(tentative, self.bits, taps, five_tap)
            self.bits = [tentative] + self.bits[:3]
            self.error_window = [sample_k] + self.error_window[:TAPS - 1]
            read = (level - y_k, list(self.error_window), defect_k)
        if read is not None:
            paired, window, defect_k = read
            gradient = [((paired * x) << 14) >> cfg.mu_shift for x in window]
            self.error_pipe.appendleft((gradient, defect_k))
        else:
            self.error_pipe.appendleft(None)

        self.error_out = self.error_paired
        self.error_paired = read[0] if read is not None else None

        # accumulator update
        freeze = ((not cfg.lms_en) or (not adapt) or hold_defect or hold_settle
                  or (e4 is not None and e4[1]))
        if self.init:
            new_acc = [signed(c, 16) << 16 for c in cfg.coef_init]
        elif hold_defect and not self.hold_q:
            new_acc = [c << 16 for c in self.snap_old]
        elif e4 is not None and not freeze:
            new_acc = [clamp(a + g - leak, -2 ** 31, 2 ** 31 - 1)
                       for a, g, leak in zip(self.acc, e4[0], self.leak)]
        else:
            new_acc = list(self.acc)

        # snapshots
        if self.init:
            self.snap_new = [signed(c, 16) for c in cfg.coef_init]
            self.snap_old = list(self.snap_new)
        elif self.snap_count == SNAP_PERIOD - 1 and not hold_defect and not self.hold_q:
            self.snap_old = self.snap_new
            self.snap_new = coef
        self.snap_count = (self.snap_count + 1) % SNAP_PERIOD

        self.leak = [a >> cfg.leak_shift if cfg.leak_shift else 0 for a in self.acc]
        self.acc = new_acc
        self.hold_q = int(bool(hold_defect))
        self.init = False

        # output register and pairing FIFO
        if finished is not None:
            _, y, defect, sample = finished
            self.eq = EqSample(1, y, defect)
            if len(self.fifo) < self.fifo_depth:
                self.fifo.append((sample, y, defect))
        else:
            self.eq = EqSample(0, self.eq.sample, self.eq.defect)
        return out, coef
