from collections import deque
from dataclasses import dataclass, field

from .common import clamp, signed
from .posteq import EqSample, target_level
from .timing import INTERP_DELAY, Strobe, interpolate

TAPS = 5
CENTRE = (TAPS - 1) // 2
NEIGHBOURS = 2
SKEW_MAX = 8
MAIN_DELAY = SKEW_MAX + CENTRE
EQ_DELAY = 5
REF_DEPTH = 2 * SKEW_MAX + EQ_DELAY
ALIGN_CYCLES = 6
PIPE_DEPTH = 8
STORE_DEPTH = 32
SNAP_PERIOD = 128
ACC_MIN = -2 ** 31
ACC_MAX = 2 ** 31 - 1


@dataclass
class XtcCfg:
    subtract: int = 0
    adapt: int = 0
    mu_shift: int = 4
    leak_shift: int = 20
    skew: list = field(default_factory=lambda: [0, 0])


@dataclass
class TapWrite:
    write: int = 0
    neighbour: int = 0
    index: int = 0
    value: int = 0


@dataclass
class Neighbour:
    run: int = 0
    phase_lock: int = 0
    settle: int = 0


@dataclass
class RefSample:
    """Output of a reference interpolator in one cycle."""
    valid: int = 0
    defect: int = 0
    sample: int = 0


@dataclass
class XtcOut:
    eq: EqSample
    tick: int
    error_valid: int
    error: int
    coef: list
    present: list
    clear: list


class ContractError(Exception):
    pass


LEGAL_TAPS = (3, 5, 7)


def skew_offset(skew):
    return SKEW_MAX + EQ_DELAY - clamp(signed(skew, 5), -SKEW_MAX, SKEW_MAX)


def main_delay(taps):
    return SKEW_MAX + (taps - 1) // 2


class Xtc:
    def __init__(self, taps=TAPS):
        if taps not in LEGAL_TAPS:
            raise ValueError(f"XTC_TAPS must be odd from 3 to 7, not {taps}")
        self.taps = taps
        self.main_delay = main_delay(taps)
        self.acc = [[0] * taps for _ in range(NEIGHBOURS)]
        self.coef_cache = None
        self.leak = [[0] * taps for _ in range(NEIGHBOURS)]
        self.snap_new = [[0] * taps for _ in range(NEIGHBOURS)]
        self.snap_old = [[0] * taps for _ in range(NEIGHBOURS)]
        self.neighbour_q = [Neighbour() for _ in range(NEIGHBOURS)]
        self.eq = EqSample()
        self.present = [0] * NEIGHBOURS
        self.clear_datapath()

    def clear_datapath(self):
        taps = self.taps
        self.main = [None] * self.main_delay
        self.line = [[(0, 0)] * REF_DEPTH for _ in range(NEIGHBOURS)]
        self.window = [[(0, 0)] * taps for _ in range(NEIGHBOURS)]
        self.align = [deque([None] * ALIGN_CYCLES) for _ in range(NEIGHBOURS)]
        self.filter_pipe = deque([None] * (PIPE_DEPTH - 1))
        self.store = deque()
        self.bits = [0] * 4
        self.decision = [[(0, 0)] * taps for _ in range(NEIGHBOURS)]
        self.e1 = self.e2 = self.e3 = self.e4 = None
        self.tick = 0
        self.hold_q = 0
        self.snap_count = 0
        self.eq = EqSample()

    def coefficients(self):
        if self.coef_cache is None:
            self.coef_cache = [[signed(a >> 16, 16) for a in row] for row in self.acc]
        return [list(row) for row in self.coef_cache]

    def step(self, flush=0, cfg=None, tap_write=None, hold_defect=0, hold_settle=0,
             neighbours=None, refs=None, eq=None, tentative=None, taps=(3, 4, 0), five_tap=0,
             adapt=1):
        """One cycle. neighbours are the neighbour_i ports, refs the outputs of the two
        reference interpolators, eq the eq_i port, tentative a bit or None and adapt the
        adapt_i level of the own beam. Returns the outputs of this cycle."""
        cfg = cfg or XtcCfg()
        tap_write = tap_write or TapWrite()
        neighbours = neighbours or [Neighbour() for _ in range(NEIGHBOURS)]
        refs = refs or [RefSample() for _ in range(NEIGHBOURS)]
        eq = eq or EqSample()
        coef = self.coefficients()
        error_valid = int(self.e2 is not None)
        out = XtcOut(EqSample(self.eq.valid, self.eq.sample, self.eq.defect), self.tick,
                     error_valid, self.e2[1] if error_valid else 0, coef, list(self.present),
                     [n.settle for n in self.neighbour_q])

        # alignment shifts, good flag taken as the sample leaves the interpolator.
        # Only flush_i clears them (reading chosen), an inactive neighbour just stops feeding them
        aligned = []
        for j in range(NEIGHBOURS):
            aligned.append(self.align[j].pop())
            ref = refs[j]
            if ref.valid:
                good = int(not ref.defect and self.neighbour_q[j].phase_lock)
                self.align[j].appendleft((signed(ref.sample, 10), good))
            else:
                self.align[j].appendleft(None)

        strobe = eq.valid and not flush
        if not strobe and not flush and any(a is not None for a in aligned):
            raise ContractError("aligned reference sample without a strobe")

        # filter pipeline, X2 multiplies with the taps of this cycle
        finished = self.filter_pipe.pop()
        for index, stage in enumerate(self.filter_pipe):
            if stage is not None and stage[0] == "x1":
                y, defect, subtract, window, entry = stage[1:]
                total = y << 14
                if subtract:
                    total -= sum(coef[j][m] * window[j][m][0]
                                 for j in range(NEIGHBOURS) for m in range(self.taps))
                self.filter_pipe[index] = ("x2", clamp((total + 8192) >> 14, -128, 127),
                                           defect, entry)

        # delay lines and windows of the input strobe
        x1 = None
        if strobe:
            for j in range(NEIGHBOURS):
                arriving = aligned[j]
                if arriving is None:
                    self.line[j] = [(0, 0)] * REF_DEPTH
                    self.window[j] = [(0, 0)] * self.taps
                    continue
                offset = skew_offset(cfg.skew[j])
                selected = self.line[j][offset - 1]
                self.line[j] = [arriving] + self.line[j][:REF_DEPTH - 1]
                self.window[j] = [selected] + self.window[j][:self.taps - 1]
            oldest = self.main[self.main_delay - 1]
            self.main = [(signed(eq.sample, 8), int(bool(eq.defect)))] + self.main[:-1]
            if oldest is not None:
                window = [list(w) for w in self.window]
                entry = [w[0] for w in self.window]
                x1 = ("x1", oldest[0], oldest[1], int(bool(cfg.subtract)), window, entry)
        self.filter_pipe.appendleft(x1)
        self.present_next = [int(a is not None) for a in aligned] if strobe else None

        # store read and error pipeline
        e4 = self.e4
        read = None
        if tentative is not None and not flush:
            if not self.store:
                raise ContractError("store read while empty")
            z, defect, entry = self.store.popleft()
            level = target_level(tentative, self.bits, taps, five_tap)
            self.bits = [tentative] + self.bits[:3]
            for j in range(NEIGHBOURS):
                self.decision[j] = [entry[j]] + self.decision[j][:self.taps - 1]
            read = (z, level, defect, [list(row) for row in self.decision])
        e4_next = None
        if self.e3 is not None:
            defect, error, samples, good = self.e3
            # mu_shift of the cycle that loads E4, and the freeze of the cycle E4 is valid in
            terms = [[((-error * u) << 14) >> cfg.mu_shift for u in row] for row in samples]
            e4_next = (defect, terms, good)
        e3_next = self.e2
        e2_next = None
        if self.e1 is not None:
            z, level, defect, windows = self.e1
            good = [int(all(g for _, g in windows[j])) for j in range(NEIGHBOURS)]
            samples = [[u for u, _ in windows[j]] for j in range(NEIGHBOURS)]
            e2_next = (defect, level - z, samples, good)
        e1_next = read

        # taps
        freeze = (not cfg.adapt or not cfg.subtract or not adapt or hold_defect or hold_settle
                  or (e4 is not None and e4[0]))
        restore = hold_defect and not self.hold_q
        take = self.snap_count == SNAP_PERIOD - 1 and not hold_defect and not self.hold_q \
            and not flush
        for j in range(NEIGHBOURS):
            settle = self.neighbour_q[j].settle
            frozen = freeze or (e4 is not None and not e4[2][j])
            acc = self.acc[j]
            leak = self.leak[j]
            snap_new = self.snap_new[j]
            snap_old = self.snap_old[j]

            # a write to a slot at or above TAPS changes nothing (reading chosen)
            written = None
            if tap_write.write and tap_write.neighbour == j and 0 <= tap_write.index < self.taps:
                written = tap_write.index
            if settle:
                updated = [0] * self.taps
            elif flush:
                updated = list(acc)
            elif restore:
                updated = [value << 16 for value in snap_old]
            elif e4 is not None and not frozen:
                updated = [min(max(value + term - old, ACC_MIN), ACC_MAX)
                           for value, term, old in zip(acc, e4[1][j], leak)]
            else:
                updated = list(acc)
            if written is not None and not settle:
                updated[written] = signed(tap_write.value, 16) << 16
            if settle:
                snap_new[:] = [0] * self.taps
                snap_old[:] = [0] * self.taps
            else:
                if take:
                    snap_old[:] = snap_new
                    snap_new[:] = coef[j]
                if written is not None:
                    snap_new[written] = signed(tap_write.value, 16)
                    snap_old[written] = snap_new[written]
            leak[:] = [value >> cfg.leak_shift for value in acc] if cfg.leak_shift \
                else [0] * self.taps
            if updated != acc:
                self.coef_cache = None
            acc[:] = updated
        self.snap_count = (self.snap_count + 1) % SNAP_PERIOD
        self.hold_q = int(bool(hold_defect))

        # output register and store write
        if finished is not None:
            _, z, defect, entry = finished
            self.eq = EqSample(1, z, defect)
            if len(self.store) >= STORE_DEPTH and read is None:
                raise ContractError("store written while full")
            self.store.append((z, defect, entry))
        else:
            self.eq = EqSample(0, self.eq.sample, self.eq.defect)

        self.tick = int(bool(strobe))
        self.e1, self.e2, self.e3, self.e4 = e1_next, e2_next, e3_next, e4_next
        # status present is registered at each input strobe and cleared by a flush (reading chosen)
        if self.present_next is not None:
            self.present = self.present_next
        self.neighbour_q = [Neighbour(n.run, n.phase_lock, n.settle) for n in neighbours]

        # eq_o is cleared to zero by a flush, as in the post-equalizer
        if flush:
            self.present = [0] * NEIGHBOURS
            self.clear_datapath()
        return out


@dataclass
class NeighbourPort:
    """neighbour_o of a beam, loaded from the beam's signals of the cycle before."""
    lanes: object = None
    run: int = 0
    phase_lock: int = 0
    settle: int = 0


class ReferenceInterp:
    """A second nrc_interp on a neighbour's lanes, driven by the beam's own delayed strobes."""

    def __init__(self):
        self.cycle = 0
        self.clear()

    def clear(self):
        self.words = []
        self.strobes = []
        self.scheduled = {}

    def step(self, lanes, strobe, flush):
        """lanes of the neighbour, strobe (base, mu) or None; returns strobe_o of this cycle."""
        t = self.cycle
        self.cycle += 1
        out = self.scheduled.pop(t, None)
        if flush:
            self.clear()
        elif lanes is not None and lanes.valid:
            samples = [lanes.sample0, lanes.sample1] if lanes.mode == 0 else [lanes.sample0]
            self.words.append((samples, lanes.defect, lanes.mode, t))
            self.strobes.append(strobe)
            self._schedule()
        if out is None:
            return RefSample()
        return RefSample(1, out.defect, out.sample & 0x3FF)

    def _schedule(self):
        # the strobe of word k leaves INTERP_DELAY cycles after word k + 2, as in nrc_interp
        k = len(self.words) - 3
        if k < 0 or self.strobes[k] is None:
            return
        base, mu = self.strobes[k]

        def sample(word, lane):
            return self.words[word][0][lane] if word >= 0 else 0

        if self.words[k][2] == 0:
            if base == 0:
                window = (sample(k - 1, 1), sample(k, 0), sample(k, 1), sample(k + 1, 0))
            else:
                window = (sample(k, 0), sample(k, 1), sample(k + 1, 0), sample(k + 1, 1))
        else:
            window = (sample(k - 1, 0), sample(k, 0), sample(k + 1, 0), sample(k + 2, 0))
        arrival = self.words[k + 2][3]
        self.scheduled[arrival + INTERP_DELAY] = Strobe(interpolate(*window, mu),
                                                       self.words[k][1])


class CancellerPath:
    """nrc_xtc as a beam of nrc_rdc4 holds it: the lane registers of both neighbours, the
    strobe delay, the reference interpolators and the canceller."""

    def __init__(self, taps=TAPS):
        self.xtc = Xtc(taps)
        self.lanes_q = [None] * NEIGHBOURS
        self.strobe_delay = [(None, 0), (None, 0)]
        self.interps = [ReferenceInterp() for _ in range(NEIGHBOURS)]
        self.out = None

    def error(self):
        """error_o of the coming cycle, the value when valid or None."""
        return self.xtc.e2[1] if self.xtc.e2 is not None else None

    def coefficients(self):
        return self.xtc.coefficients()

    def step(self, flush, cfg, tap_write, hold_defect, hold_settle, mode, strobe, neighbours,
             eq, tentative, taps, five_tap, adapt=1):
        """strobe is the own NCO strobe (base, mu) or None and mode the mode of the own lanes,
        both of this cycle; neighbours are the two neighbour_i ports (NeighbourPort)."""
        delayed_strobe, delayed_mode = self.strobe_delay[1]
        refs = []
        for j in range(NEIGHBOURS):
            lanes = self.lanes_q[j]
            active = (self.xtc.neighbour_q[j].run and lanes is not None
                      and lanes.mode == delayed_mode)
            refs.append(self.interps[j].step(lanes, delayed_strobe, flush or not active))
        ports = [Neighbour(n.run, n.phase_lock, n.settle) for n in neighbours]
        self.out = self.xtc.step(flush=flush, cfg=cfg, tap_write=tap_write,
                                 hold_defect=hold_defect, hold_settle=hold_settle,
                                 neighbours=ports, refs=refs, eq=eq, tentative=tentative,
                                 taps=taps, five_tap=five_tap, adapt=adapt)
        self.lanes_q = [n.lanes for n in neighbours]
        self.strobe_delay = [(strobe, mode), self.strobe_delay[0]]
        if flush:
            self.strobe_delay = [(None, 0), (None, 0)]
        return self.out
