import math
from collections import Counter, deque
from dataclasses import dataclass
from typing import NamedTuple

from .common import clamp, signed

ONE = 1 << 21
NOMINAL_PERIOD = 4 * ONE
NCO_W = 24
INTERP_DELAY = 10
PD_DELAY = 2
ESTIMATE_AGE = 64
PULL_IN_RANGE = 1 << 30
FIRST_SPAN = 6

ENTRY_COUNT = 31
COUNT_W = 10
SETTLE_THR_SHIFT = 20
SETTLE_PARTS = 4
FD_CLEAN_WINDOWS = 4

PULL_IN = 0
ACQUIRE = 1
TRACK = 2

PHASOR_STEPS = 64
PHASOR_SCALE = 127


def _nearest(value):
    return math.floor(value + 0.5)


# unit phasors of the pull-in, computed here from their definition rather than read from the
# table of the RTL
PHASORS = [(_nearest(PHASOR_SCALE * math.cos(2 * math.pi * p / PHASOR_STEPS)),
            _nearest(PHASOR_SCALE * math.sin(2 * math.pi * p / PHASOR_STEPS)))
           for p in range(PHASOR_STEPS)]


def phasor_index(error):
    """Phase of a crossing error over a nominal period, in 64 steps."""
    return ((error + (1 << 16)) >> 17) % PHASOR_STEPS


@dataclass
class TimingCfg:
    timing_en: int = 1
    fd_en: int = 1
    exp_phase: int = 0
    pd_amp_thr: int = 4
    kp_acq_shift: int = 2
    kp_trk_shift: int = 5
    ki_acq_shift: int = 9
    ki_trk_shift: int = 12
    fd_win_shift: int = 6
    fd_lock_thr: int = 128
    ph_lock_thr: int = 128
    favg_shift: int = 13
    ph_exit_thr: int = 128
    ph_exit_shift: int = 5
    fd_grid_thr: int = 128
    reacq_level: int = 0
    reacq_confirm: int = 0
    settle_en: int = 0
    settle_shift: int = 6
    settle_thr: int = 32


@dataclass
class HfAid:
    """hf_i of one beam: head frequency orders and bounds."""
    aid: int = 0
    valid: int = 0
    member: int = 0
    restart: int = 0
    freq: int = 0
    low: int = 0
    high: int = 0
    shared: int = 0
    pull: int = 0
    start: int = 0
    block: int = 0
    window: int = 0


NO_AID = HfAid()


@dataclass
class HfBeam:
    """hf_o of one beam in one cycle."""
    pull_in: int = 0
    held: int = 0
    at_edge: int = 0
    state: int = PULL_IN
    result: int = 0
    result_good: int = 0
    step: int = 0
    acc: int = 0
    phasor: int = 0
    re: int = 0
    im: int = 0


def track_ceiling(cfg):
    """Ceiling of the lock counter in TRACK."""
    return (1 << clamp(cfg.ph_exit_shift, 5, COUNT_W)) - 1


class FirstStage(NamedTuple):
    inc: int
    rho: int
    good: bool
    track_good: bool
    rho_ok: bool


@dataclass
class Strobe:
    sample: int
    defect: int


def interpolate(xm, x0, x1, x2, mu):
    v3 = -xm + 3 * x0 - 3 * x1 + x2
    v2 = 3 * xm - 6 * x0 + 3 * x1
    v1 = -2 * xm - 3 * x0 + 6 * x1 - x2
    g2 = 4 * v2 + ((mu * v3 + 32) >> 6)
    g1 = 4 * v1 + ((mu * g2 + 128) >> 8)
    t = (mu * g1 + 128) >> 8
    return clamp(x0 + ((t * 10923 + 131072) >> 18), -512, 511)


def crossing_error(a, b, offset, remainder, period, expected):
    falling = a >= 0 and b < 0
    values = [(16 - m) * a + m * b for m in range(1, 16, 2)]
    if falling:
        f = sum(1 for v in values if v >= 0)
    else:
        f = sum(1 for v in values if v <= 0)
    tau = offset * ONE + f * (1 << 18)
    # past grid points remainder - j P, as in the formula of the text
    for j in range(4):
        error = tau - remainder - expected + j * period
        if error + (period >> 1) >= 0:
            return error
    return error


PRODUCT_DELAY = 4


class PhasorSums:
    """Block sums, products and window sums of the phasor pull-in of one member."""

    def __init__(self):
        self.clear(0)
        self.current = (0, 0)
        self.before = (0, 0)
        self.result = None

    def clear(self, block):
        self.count = 0
        self.empty_block(block)
        self.products = (0, 0)
        self.pipe = deque([None] * PRODUCT_DELAY)

    def empty_block(self, block):
        half = 1 << (block - 1) if block else 0
        self.accumulator = (half, half)
        self.has_current = 0

    def step(self, live, hold, error, strobe, hf):
        """End of one cycle of the loop; error is pd_error_q or None. Leaves the result pulse
        of the next cycle in self.result."""
        block, window = hf.block, hf.window
        self.result = None
        if not live:
            self.clear(block)
            return

        # the product that entered four cycles before reaches the window sum. The pipeline runs
        # on through a hold, so a product formed before it still counts
        leaving = self.pipe.popleft()
        entering = None
        if leaving is not None:
            product, window_end = leaving
            if product is not None:
                self.products = (self.products[0] + product[0],
                                 self.products[1] + product[1])
            if window_end:
                self.result = self.products
                self.products = (0, 0)

        if hold:
            self.empty_block(block)
        else:
            u, v = PHASORS[phasor_index(error)] if error is not None else (0, 0)
            window_end = strobe and self.count + 1 == 1 << window
            block_end = strobe and ((self.count + 1) % (1 << block) == 0 or window_end)
            if block_end:
                had_current = self.has_current
                self.before = self.current
                self.current = ((self.accumulator[0] + u) >> block,
                                (self.accumulator[1] + v) >> block)
                self.empty_block(block)
                self.has_current = 1
                product = None
                if had_current:
                    (xp, yp), (xc, yc) = self.before, self.current
                    product = (xp * xc + yp * yc, xp * yc - yp * xc)
                entering = (product, window_end)
            else:
                self.accumulator = (self.accumulator[0] + u, self.accumulator[1] + v)
            if window_end:
                self.count = 0
            elif strobe:
                self.count += 1
        self.pipe.append(entering)


class Timing:
    """NCO, interpolator and timing loop of one beam, cycle by cycle. With phasor set the
    loop is built for nrc_rdc4 and a member of the shared pull-in sends phasor results."""

    def __init__(self, phasor=False):
        self.sums = PhasorSums() if phasor else None
        self.period = NOMINAL_PERIOD
        self.mode_8x = False
        # counts of head frequency and settle events, which tests use to judge their stimulus
        self.events = Counter()
        self.clear()

    def clear(self):
        self.remainder = 0
        self.carry = 0
        self.words = []
        self.word_strobes = []
        self.interp_out = {}
        self.cycle_count = getattr(self, "cycle_count", 0)
        self.pd_pipe = deque([None] * PD_DELAY)
        self.prev_sample = None
        self.last_qualified = False
        self.clear_loop()

    def clear_loop(self):
        self.state = PULL_IN
        self.acc = 0
        self.sum = 0
        self.window_count = 0
        self.used = 0
        self.off_grid = 0
        self.clean_history = 0
        self.lock_count = 0
        self.corr = 0
        self.stage1 = None
        self.e_prev = [0, 0]
        self.prev_ok = [0, 0]
        self.fd_close = None
        self.tail = 0
        self.hold_prev = 0
        self.locks_prev = (0, 0)
        self.pd_first = True
        self.freq_next_for_period = 0
        self.est = 0
        self.est_prev = 0
        self.clear_estimator(FIRST_SPAN)
        self.at_edge = 0
        self.pending = 0
        self.avg_restart = 0
        self.settle_count = 0
        self.settle_origins = [0] * SETTLE_PARTS
        self.settle_pointer = 0
        self.settle_filled = 0
        self.settled = 0
        self.settle_mark = 1
        self.settle_test = 0

    def clear_estimator(self, span):
        self.origin = 1
        self.count = 0
        self.span = span
        self.phase = 0
        self.age = 0
        self.dev = None
        self.copies = None

    @property
    def freq(self):
        return self.acc >> 12

    def status(self):
        return {"freq": self.freq, "freq_avg": self.est >> 12,
                "freq_lock": int(self.state != PULL_IN), "phase_lock": int(self.state == TRACK),
                "coasting": self.hold_prev}

    def beam_out(self, hold, clear):
        """hf_o of the coming cycle, for its loop hold and clear."""
        pull_in = int(self.state == PULL_IN and not hold and not clear)
        result = int(self.fd_close is not None and bool(pull_in))
        phasor = self.sums.result if self.sums is not None else None
        return HfBeam(pull_in=pull_in, held=int(bool(hold)), at_edge=self.at_edge,
                      state=self.state, result=result,
                      result_good=int(bool(result and self.fd_close[1])),
                      step=self.fd_close[0] if result else 0, acc=self.acc,
                      phasor=int(phasor is not None), re=phasor[0] if phasor else 0,
                      im=phasor[1] if phasor else 0)

    def step(self, lanes, hold_defect=0, hold_settle=0, flush=0, cfg=None, hf=None):
        """lanes: preeq Lanes of this cycle, hf: HfAid of this cycle. Returns (strobe_o or None,
        phase error or None, remainder_q, mu of the NCO strobe or None) for this cycle, and
        leaves hf_o of this cycle in self.hf_out."""
        cfg = cfg or TimingCfg()
        hf = hf or NO_AID
        t = self.cycle_count
        self.cycle_count += 1
        strobe_out = self.interp_out.pop(t, None)
        pd_out = self.pd_pipe.popleft()
        remainder_now = self.remainder
        status = self.status()
        hold = int(bool(hold_defect or hold_settle or self.tail))
        self.hf_out = self.beam_out(hold, flush or not cfg.timing_en)

        if flush:
            if self.sums is not None:
                self.sums.step(False, hold, None, False, hf)
            self.period = NOMINAL_PERIOD
            self.clear()
            self.span = min(FIRST_SPAN, cfg.favg_shift)
            self.pd_pipe = deque([None] * PD_DELAY)
            # coasting shows the hold of the clear cycle itself, tail included, and the error
            # register still shows the word of two cycles before
            self.hold_prev = hold
            phase_error = None if pd_out is None else pd_out[0] >> 12
            return strobe_out, phase_error, remainder_now, None, status

        valid = lanes.valid
        lane_count = (2 if lanes.mode == 0 else 1) if valid else 0
        self.mode_8x = lanes.mode == 1

        # nco
        strobe = bool(valid and self.remainder < lane_count * ONE)
        correction = clamp(self.corr, -(1 << 20), (1 << 20) - 1)
        s = self.remainder - lane_count * ONE + (self.period if strobe else 0) + correction + self.carry
        nco_mu = (self.remainder >> 13) & 255 if strobe else None
        nco_base = ((self.remainder >> 21) & 1 if lanes.mode == 0 else 0) if strobe else 0
        remainder_word = self.remainder
        period_word = self.period

        # interpolator window of words since the last clear
        if valid:
            samples = [lanes.sample0, lanes.sample1] if lanes.mode == 0 else [lanes.sample0]
            self.words.append((samples, lanes.defect, lanes.mode, t))
            self.word_strobes.append((nco_base, nco_mu) if strobe else None)
            self.schedule_interp()

        # phase detector on this word
        error = None
        if valid and cfg.timing_en:
            # the first word after a clear has no prev, but its own pair still counts
            pairs = []
            if not self.pd_first:
                pairs.append((self.prev_sample, lanes.sample0, -1))
            if lanes.mode == 0:
                pairs.append((lanes.sample0, lanes.sample1, 0))
            qualified = []
            for a, b, offset in pairs:
                crossing = (a >= 0 and b < 0) or (a < 0 and b >= 0)
                if crossing and abs(a - b) >= cfg.pd_amp_thr:
                    qualified.append((a, b, offset))
            # a crossing one sample after a qualified one is a noise glitch of the same edge
            after = bool(qualified) and qualified[0][2] == -1 and self.last_qualified
            self.last_qualified = bool(qualified) and (qualified[-1][2] == 0 or lanes.mode == 1)
            self.events["glitch"] += int(after)
            if len(qualified) == 1 and not after:
                a, b, offset = qualified[0]
                error = (signed(crossing_error(a, b, offset, remainder_word, period_word,
                                               cfg.exp_phase << 15), 24),
                         int(a >= 0 and b < 0))
            self.pd_first = False
            self.prev_sample = lanes.sample1 if lanes.mode == 0 else lanes.sample0
        elif not cfg.timing_en:
            self.pd_first = True
        if not cfg.timing_en:
            self.pd_pipe = deque([None] * (PD_DELAY - 1))
        self.pd_pipe.append(error)

        # loop filter
        self.loop(pd_out, strobe, hold, cfg, (lane_count, strobe, remainder_word), hf)
        self.tail = (64 if lanes.mode else 32) if hold_defect and cfg.timing_en else max(self.tail - 1, 0)

        # nco registers
        self.remainder = max(s, 0)
        self.carry = min(s, 0)
        self.period = NOMINAL_PERIOD + (self.freq_next_for_period if cfg.timing_en else 0)
        phase_error = None if pd_out is None else pd_out[0] >> 12
        return strobe_out, phase_error, remainder_now, nco_mu, status

    def schedule_interp(self):
        # reading chosen: with gaps, the strobe of word k leaves ten cycles after word k + 2
        k = len(self.words) - 3
        if k < 0:
            return
        strobe = self.word_strobes[k]
        if strobe is None:
            return
        base, mu = strobe

        def sample(word, lane):
            if word < 0:
                return 0
            return self.words[word][0][lane]

        mode = self.words[k][2]
        if mode == 0:
            if base == 0:
                window = (sample(k - 1, 1), sample(k, 0), sample(k, 1), sample(k + 1, 0))
            else:
                window = (sample(k, 0), sample(k, 1), sample(k + 1, 0), sample(k + 1, 1))
        else:
            window = (sample(k - 1, 0), sample(k, 0), sample(k + 1, 0), sample(k + 2, 0))
        arrival = self.words[k + 2][3]
        self.interp_out[arrival + INTERP_DELAY] = Strobe(interpolate(*window, mu),
                                                        self.words[k][1])

    def loop(self, detected, strobe, hold, cfg, nco, hf=NO_AID):
        """detected is the phase error with the direction of its crossing (1 falling), or
        None."""
        freq_lock, phase_lock = self.state != PULL_IN, self.state == TRACK
        self.freq_next_for_period = self.acc >> 12
        if self.sums is not None:
            live = bool(hf.pull and self.state == PULL_IN and cfg.timing_en and not hf.start)
            self.sums.step(live, hold, None if detected is None else detected[0], strobe, hf)
        if not cfg.timing_en:
            self.clear_loop()
            self.span = min(FIRST_SPAN, cfg.favg_shift)
            self.hold_prev = hold
            return

        # second stage of the previous error
        inc = None
        rho = None
        lock_count = self.lock_count
        state = self.state
        update = False
        exit_track = False
        if self.stage1 is not None:
            inc_q, rho_q, good_q, track_good_q, rho_ok_q = self.stage1
            if self.state != PULL_IN and not hold:
                inc = inc_q
                update = True
                if state == TRACK:
                    ceiling = track_ceiling(cfg)
                    passed = track_good_q
                else:
                    ceiling = ENTRY_COUNT
                    passed = good_q
                # a loop that the window holds at its edge cannot follow its track
                passed = passed and not self.at_edge
                lock_count = min(lock_count + 1, ceiling) if passed else max(lock_count - 2, 0)
                if state == TRACK and self.at_edge:
                    lock_count = 0
                    self.events["edge_exit"] += 1
                if state == ACQUIRE and lock_count == ENTRY_COUNT:
                    if cfg.settle_en and not self.settled:
                        lock_count = ENTRY_COUNT - 1
                        self.events["settle_wait"] += 1
                    else:
                        state = TRACK
                        lock_count = track_ceiling(cfg)
                elif state == TRACK and lock_count == 0:
                    state = ACQUIRE
                    exit_track = True
            if self.state == PULL_IN and not hold and rho_ok_q:
                rho = rho_q

        # head frequency orders of this cycle
        aided = bool(hf.aid and hf.valid)
        go_back = bool(not hold and (hf.restart or self.pending))
        pending = int(bool(hold and (hf.restart or self.pending)))
        load = aided and not hold and not go_back and (self.state == PULL_IN or exit_track)
        member = (bool(hf.member) and self.state == PULL_IN and not hold and not go_back
                  and not load)

        # first stage of this error, the correction leaves here
        corr = 0
        if detected is not None:
            error, fall = detected
            kp = cfg.kp_trk_shift if phase_lock else cfg.kp_acq_shift
            ki = cfg.ki_trk_shift if phase_lock else cfg.ki_acq_shift
            if self.state != PULL_IN and not hold:
                corr = error >> kp
            # residual against the last crossing of the same direction, to the nearest whole
            # number of periods of this cycle
            rho_value = error - self.e_prev[fall]
            if rho_value + (self.period >> 1) < 0:
                rho_value += self.period
            elif rho_value + (self.period >> 1) - self.period >= 0:
                rho_value -= self.period
            entry = cfg.ph_lock_thr << 14
            exit_threshold = cfg.ph_exit_thr << 14
            self.stage1 = FirstStage((error << 12) >> ki, rho_value, -entry < error < entry,
                                     -exit_threshold < error < exit_threshold,
                                     bool(self.prev_ok[fall] and not hold))
            self.e_prev[fall] = error
            self.prev_ok[fall] = int(not hold)
        else:
            self.stage1 = None
        if hold:
            self.prev_ok = [0, 0]

        # frequency detector window
        fd_close = None
        total = self.sum
        window_count = self.window_count
        used = self.used
        off_grid = self.off_grid
        clean_history = self.clean_history
        if self.state == PULL_IN and not hold:
            off = None
            if rho is not None:
                threshold = cfg.fd_grid_thr << 14
                off = int(rho <= -threshold or rho >= threshold)
                total += rho
                used = min(used + 1, (1 << 16) - 1)
                off_grid = min(off_grid + off, (1 << 16) - 1)
            if strobe:
                window_count += 1
                window = 1 << cfg.fd_win_shift
                if window_count == window:
                    value = self.sum >> (cfg.fd_win_shift + 1)
                    threshold = cfg.fd_lock_thr << (9 if self.mode_8x else 8)
                    clean = (max(1, window >> 4) <= self.used <= (window >> 2) + (window >> 3)
                             and self.off_grid <= self.used >> 1)
                    # the closing window and three of the four before it clean
                    good = (clean and bin(self.clean_history).count("1") >= FD_CLEAN_WINDOWS - 1
                            and -threshold < value < threshold)
                    fd_close = (clamp(value, -(1 << 20), (1 << 20) - 1), good)
                    clean_history = ((self.clean_history << 1 | int(clean))
                                     & ((1 << FD_CLEAN_WINDOWS) - 1))
                    total = rho if rho is not None else 0
                    used = 1 if rho is not None else 0
                    off_grid = off if off is not None else 0
                    window_count = 0
        elif self.state != PULL_IN:
            total = 0
            window_count = 0
            used = 0
            off_grid = 0
            clean_history = 0

        self.events["load_pull_in"] += int(load and self.state == PULL_IN)
        self.events["load_exit"] += int(load and exit_track)
        self.events["member"] += int(member)
        self.events["return"] += int(go_back)
        self.events["pending"] += int(pending and not self.pending)

        # pull-in ends after a good window of its own, at once without the detector, or on a load
        if not hold and self.state == PULL_IN:
            if (load or not cfg.fd_en
                    or (self.fd_close is not None and self.fd_close[1] and not member)):
                state = ACQUIRE
        if go_back:
            state = PULL_IN
            lock_count = 0

        # frequency register
        hold_start = hold and not self.hold_prev
        restart = (freq_lock and not self.locks_prev[0]) or (phase_lock and not self.locks_prev[1])
        applied = False
        limited = False
        moved = False
        if go_back:
            acc = self.acc if -PULL_IN_RANGE <= self.acc <= PULL_IN_RANGE else 0
        elif load:
            # an exit at the edge can fall in the cycle of the lock restart after an entry
            acc = hf.freq
        elif restart:
            acc = self.acc
        elif hold_start and self.state != PULL_IN:
            if self.avg_restart:
                acc = self.acc
            else:
                acc = self.est if self.age == ESTIMATE_AGE else self.est_prev
        elif hold:
            acc = self.acc
        elif member:
            acc = hf.shared if -PULL_IN_RANGE <= hf.shared <= PULL_IN_RANGE else 0
        elif self.fd_close is not None:
            # a step out of the pull-in range restarts from the nominal period
            acc = self.acc + (self.fd_close[0] << 12)
            if not -PULL_IN_RANGE <= acc <= PULL_IN_RANGE:
                acc = 0
        elif inc is not None:
            applied = True
            total = self.acc + inc
            if aided and total > hf.high:
                acc, limited = hf.high, True
            elif aided and total < hf.low:
                acc, limited = hf.low, True
            else:
                acc = total
            moved = limited and acc != self.acc
            self.events["limited"] += int(limited)
            self.events["moved"] += int(moved)
        else:
            acc = self.acc
        acc = clamp(acc, -(1 << 31), (1 << 31) - 1)
        if go_back or load:
            at_edge = 0
        elif applied:
            at_edge = int(limited)
        else:
            at_edge = self.at_edge

        # settle test over the last 2^n phase updates in ACQUIRE, judged every quarter of them
        settle_count = self.settle_count
        origins = list(self.settle_origins)
        pointer = self.settle_pointer
        filled = self.settle_filled
        settled = self.settled
        if self.settle_mark:
            if filled < SETTLE_PARTS:
                filled += 1
            elif self.settle_test:
                settled = int(abs(self.acc - origins[pointer])
                              <= cfg.settle_thr << SETTLE_THR_SHIFT)
                self.events["settled"] += settled
                self.events["unsettled"] += 1 - settled
            origins[pointer] = self.acc
            pointer = (pointer + 1) % SETTLE_PARTS
        mark, test = 0, 0
        if not hold and (self.state != ACQUIRE or moved):
            settle_count, filled, settled, mark = 0, 0, 0, 1
        elif update:
            if settle_count >= (1 << max(cfg.settle_shift, 2)) // SETTLE_PARTS - 1:
                settle_count, mark, test = 0, 1, 1
            else:
                settle_count += 1

        # frequency estimate, restarted also by a load or a moving clamp of the previous cycle
        if restart or self.avg_restart:
            self.est = self.est_prev = self.acc
            self.clear_estimator(min(FIRST_SPAN, cfg.favg_shift))
        else:
            self.estimate(cfg)
        self.copies = (nco[0], int(bool(nco[1])), nco[2], hold)

        self.acc = acc
        self.sum, self.window_count, self.used = total, window_count, used
        self.off_grid, self.clean_history = off_grid, clean_history
        self.fd_close = fd_close
        self.lock_count = lock_count
        self.state = state
        self.corr = corr
        self.locks_prev = (freq_lock, phase_lock)
        self.hold_prev = hold
        self.at_edge = at_edge
        self.pending = pending
        self.avg_restart = int(bool(load or moved))
        self.settle_count, self.settled = settle_count, settled
        self.settle_origins, self.settle_pointer, self.settle_filled = origins, pointer, filled
        self.settle_mark, self.settle_test = mark, test

    def estimate(self, cfg):
        finished = self.dev
        self.dev = None
        if finished is not None:
            dev, shift = finished
            self.est_prev = self.est
            self.est = clamp((dev << 12) >> shift, -(1 << 31), (1 << 31) - 1)
            self.age = 0
        if self.copies is None:
            return
        lanes, strobe, remainder, hold = self.copies
        step = lanes * ONE
        if hold:
            self.origin = 1
        elif strobe and self.origin:
            self.phase = step - NOMINAL_PERIOD - remainder
            self.count = 1
            self.origin = 0
        elif strobe and self.count == 1 << self.span:
            self.dev = (self.phase + remainder, self.span)
            if self.span < cfg.favg_shift:
                self.span += 1
                self.count += 1
                self.phase += step - NOMINAL_PERIOD
            else:
                self.span = cfg.favg_shift
                self.count = 1
                self.phase = step - NOMINAL_PERIOD - remainder
        elif strobe:
            self.count += 1
            self.phase += step - NOMINAL_PERIOD
        elif not self.origin:
            self.phase += step
        if strobe and not hold and finished is None:
            self.age = min(self.age + 1, ESTIMATE_AGE)
