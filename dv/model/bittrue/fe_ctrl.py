import math
from dataclasses import dataclass

from .common import clamp, signed

LEVEL_FRAC = 12
LEVEL_SHIFT = 9
SHORT_OFFSET = 53
CENTRE_FRAC = 8
CENTRE_SHIFT = 8
ARM_WAIT = 4
CATCH_SHIFT = 7
CATCH_DEPTH = 20
CATCH_MARGIN = 12
DROP_CONFIRM = 2

DB = [0] + [int(math.floor(20.0 * math.log10(n) * 256.0 / 26.0 + 0.5)) for n in range(1, 256)]


def log_level(value):
    octave = 3 if value >= 1024 else 2 if value >= 512 else 1 if value >= 256 else 0
    return DB[value >> octave] + 59 * octave


@dataclass
class FeCfg:
    gain_en: int = 1
    offset_en: int = 1
    loop_decim: int = 2
    attack_shift: int = 2
    decay_shift: int = 8
    agc_target: int = 96
    lock_window: int = 24
    gain_acq_shift: int = 2
    gain_trk_shift: int = 6
    offset_acq_shift: int = 2
    offset_trk_shift: int = 7
    dropout_thr: int = 43
    dropout_hyst: int = 12
    dropout_win_shift: int = 1
    offtrack_thr: int = 160
    offtrack_hyst: int = 4
    centre_win: int = 48
    drift_win: int = 32
    defect_mask: int = 0xF
    snap_shift: int = 2
    slow_avg_shift: int = 8
    drift_hold_limit: int = 32
    quiet_set: int = 64
    quiet_clear: int = 80


@dataclass
class FeOut:
    gain_code: int
    offset_code: int
    defect: int
    gain_lock: int
    offset_lock: int
    dropout: int
    offtrack: int
    defect_start: int
    drift_disable: int


class Loop:
    def __init__(self, init):
        self.acc = init << 8
        self.avg = init << 8
        self.snap_new = init
        self.snap_old = init
        self.lock = 0
        self.count = 0
        self.diff = 0
        self.dev = 0
        self.mag = 0
        self.step = 0

    @property
    def code(self):
        return self.acc >> 8


class FeCtrl:
    def __init__(self):
        self.gain = Loop(128)
        self.offset = Loop(0)
        self.clear_registers()
        self.target_db = 0
        self.drop_clear = 0
        self.track_clear = 0
        self.centre_clear = 0
        self.drift_clear = 0
        self.hold_limit = 0
        self.gain_lag1 = self.gain_lag2 = self.gain_ref = 128

    def clear_registers(self):
        # reading chosen: cyc_q is one of the registers that flush to 0
        self.cycle = 0
        self.warm = 0
        self.signal = 0
        self.quiet = 0
        self.hi = self.lo = 0
        self.peak = self.bottom = 0
        self.span = 0
        self.sum = 0
        self.env_db = 0
        self.gain_err = 0
        self.pair = [0, 0, 0, 0]
        self.bit = 0
        self.amp = 0
        self.short = 0
        self.centre_diff = 0
        self.centre_avg = 0
        self.amp_avg = 0
        self.short_avg = 0
        self.pick = 0
        self.short_log = 0
        self.short_level = 0
        self.drop_rel = 0
        self.track_diff = 0
        self.track_avg = 0
        self.track_count = 0
        self.track_mute = 0
        self.drop_held = 0
        self.catch = 0
        self.catch_count = 0
        self.catch_sum = 0
        self.catch_check = 0
        self.catch_low = 0
        self.catch_target = 0
        self.drop_run = 0
        self.dropout = self.track = self.centre_flag = self.drift = 0
        self.defect = 0
        self.start = 0
        self.disable = 0
        self.arm = 0
        self.hold_count = 0
        self.settle = 0
        self.blank = 0

    def outputs(self):
        return FeOut(
            gain_code=self.gain.code, offset_code=self.offset.code, defect=self.defect,
            gain_lock=self.gain.lock, offset_lock=self.offset.lock, dropout=self.dropout,
            offtrack=int(bool(self.track or self.centre_flag or self.drift)),
            defect_start=self.start, drift_disable=self.disable)

    def step(self, adc, flush=0, cfg=None, gain_init=128, offset_init=0, mode=0):
        """One cycle with the pair on adc_i; returns the outputs of this cycle."""
        cfg = cfg or FeCfg()
        out = self.outputs()
        gain_init &= 255
        offset_init = signed(offset_init, 8)
        m = 1 if mode else 0
        x0, x1 = signed(adc[0], 8), signed(adc[1], 8)
        mask = cfg.defect_mask

        def low_bits(k):
            return self.cycle & ((1 << k) - 1)

        k = cfg.loop_decim + 2 + m
        tick = bool(self.warm) and low_bits(k) == (1 << k) - 1
        k = cfg.snap_shift + 4 + m
        snap_tick = low_bits(k) == (1 << k) - 1

        # trackers
        a = cfg.attack_shift
        d = max(cfg.decay_shift, 3) + m
        high, low = self.hi << 8, self.lo << 8
        if high > self.peak:
            peak = self.peak + (high >> a) - (self.peak >> a)
        else:
            peak = self.peak - (self.span >> d)
        if low < self.bottom:
            bottom = self.bottom + (low >> a) - (self.bottom >> a)
        else:
            bottom = self.bottom + (self.span >> d)
        span = (self.peak - self.bottom) & 0xFFFF
        total = signed(self.peak + self.bottom + 128, 18)
        env = self.span >> 8
        centre = self.sum >> 8

        # gain and offset error registers
        gain, offset = self.gain, self.offset
        env_db = DB[env]
        target_db = DB[cfg.agc_target & 255]
        gain_err = signed(self.target_db - self.env_db, 10)
        gain_mag = abs(self.gain_err)
        g = cfg.gain_trk_shift if gain.lock else cfg.gain_acq_shift
        gain_step = (self.gain_err << 8) >> g
        centre_mag = abs(centre)
        o = cfg.offset_trk_shift if offset.lock else cfg.offset_acq_shift
        offset_step = (centre << 8) >> o

        # reference gain code
        if tick:
            gain_lag1, gain_lag2 = gain.code, self.gain_lag1
        else:
            gain_lag1, gain_lag2 = self.gain_lag1, self.gain_lag2
        gain_ref = min(gain.code, self.gain_lag1, self.gain_lag2)

        # bit-averaged amplitude measure
        pair = self.hi + self.lo
        if m:
            bit = sum(self.pair)
        else:
            bit = 2 * (self.pair[0] + self.pair[1])
        amp = min(abs(self.bit - 4 * centre), 2047)
        amp_avg = min(abs(self.bit - (self.centre_avg >> (CENTRE_FRAC - 2))), 2047)
        k = cfg.dropout_win_shift + 2 + m
        short = self.short + (signed((self.amp << 4) - self.short, 16) >> k)
        short_avg = self.short_avg + (signed((self.amp_avg << 4) - self.short_avg, 16) >> k)
        pick = int(self.short_avg < self.short)
        short_log = log_level((self.short_avg if self.pick else self.short) >> 4)

        # slow centre, which long runs and noise peaks hardly move
        centre_diff = signed((centre << CENTRE_FRAC) - self.centre_avg, 19)
        if not self.warm:
            centre_avg = centre << CENTRE_FRAC
        else:
            centre_avg = self.centre_avg + (self.centre_diff >> (CENTRE_SHIFT + m))
        short_level = signed(self.short_log + SHORT_OFFSET - self.gain_ref, 12)

        # smoothed level
        track_level = self.track_avg >> LEVEL_FRAC
        drop_rel = signed(self.short_level - track_level, 12)
        track_diff = signed((self.short_level << LEVEL_FRAC) - self.track_avg, 25)
        held = bool(self.dropout and mask & 1)
        if not self.warm:
            track_avg = self.short_level << LEVEL_FRAC
        elif held:
            track_avg = self.track_avg
        elif self.catch_low:
            track_avg = self.catch_target << LEVEL_FRAC
        else:
            track_avg = self.track_avg + (self.track_diff >> (LEVEL_SHIFT + m))

        # catch-up after a dropout hold: the level seen over 2^(7 + m) cycles after the hold
        # replaces the frozen smoothed level when it stays more than CATCH_DEPTH below it, and
        # every replacement opens another window
        k = CATCH_SHIFT + m
        if not self.warm or held:
            catch, catch_count, catch_sum = 0, 0, 0
        elif self.drop_held or self.catch_low:
            catch, catch_count, catch_sum = 1, 0, 0
        elif self.catch:
            catch = int(self.catch_count != (1 << k) - 1)
            catch_count = (self.catch_count + 1) & 0xFF
            catch_sum = signed(self.catch_sum + self.short_level, 20)
        else:
            catch, catch_count, catch_sum = 0, self.catch_count, self.catch_sum
        catch_check = int(bool(self.warm and not held and self.catch
                               and self.catch_count == (1 << k) - 1))
        catch_mean = self.catch_sum >> k
        catch_low = int(bool(self.warm and not held and self.catch_check
                             and catch_mean + CATCH_DEPTH < track_level))
        catch_target = signed(catch_mean + CATCH_MARGIN, 12)

        # arming and disable
        steered = (self.centre_flag and mask & 4) or (self.drift and mask & 8)
        amplitude = (self.dropout and mask & 1) or (self.track and mask & 2)
        count_d = bool(self.arm and self.defect and steered and not amplitude
                       and (self.start or tick))
        track_alone = bool(self.track and mask & 2 and not (self.dropout and mask & 1))
        track_count_d = bool(self.defect and track_alone and (self.start or tick))
        mute_d = track_count_d and self.track_count >= self.hold_limit
        disable_d = (count_d and self.hold_count >= self.hold_limit) or mute_d
        track_back = track_level >= self.track_clear
        locked = bool(gain.lock and offset.lock)
        arm_d = (not self.arm and locked and self.settle == ARM_WAIT and not self.defect
                 and not flush)

        # the smoothed level follows a genuine level change for a few of its time constants
        # after the loops lock, so arming waits ARM_WAIT level periods
        k = LEVEL_SHIFT + m
        level_tick = low_bits(k) == (1 << k) - 1
        if flush or disable_d or not locked:
            settle = 0
        elif level_tick and self.settle < ARM_WAIT:
            settle = self.settle + 1
        else:
            settle = self.settle

        # a beam without a signal since reset or flush warms up again once the signal arrives
        restart = bool(self.warm and not self.signal and self.quiet
                       and self.short_level >= 2 * cfg.quiet_clear)

        # flags, held at 0 until warm
        active = self.warm and not flush and not restart
        if not active:
            dropout = quiet = track = centre_flag = drift = drop_run = 0
        else:
            if self.quiet:
                quiet = int(self.short_level < 2 * cfg.quiet_clear)
            else:
                quiet = int(self.short_level < 2 * cfg.quiet_set)
            # the fall must last DROP_CONFIRM channel bits, so a short dip of the data pattern
            # on a weak track does not set the flag
            deep = self.drop_rel < -2 * cfg.dropout_thr
            drop_run = min(self.drop_run + 1, 7) if deep else 0
            if self.dropout:
                dropout = int(not self.drop_rel >= -self.drop_clear)
            else:
                dropout = int(deep and self.drop_run >= (DROP_CONFIRM << (1 + m)) - 1)
            dropout |= quiet
            if self.track_mute or mute_d:
                track = 0
            elif self.track:
                track = int(not track_level >= self.track_clear)
            else:
                track = int(track_level < 2 * cfg.offtrack_thr)
            if not self.arm or self.blank or disable_d:
                centre_flag = drift = 0
            else:
                if self.centre_flag:
                    centre_flag = int(not offset.mag <= self.centre_clear)
                else:
                    centre_flag = int(offset.mag > cfg.centre_win)
                if self.drift:
                    drift = int(not (gain.dev <= self.drift_clear and offset.dev <= self.drift_clear))
                else:
                    drift = int(gain.dev > cfg.drift_win or offset.dev > cfg.drift_win)
        defect_d = int(bool((dropout and mask & 1) or (track and mask & 2)
                            or (centre_flag and mask & 4) or (drift and mask & 8)))
        restore = defect_d and not self.defect

        # accumulators, locks, snapshots and averages
        updates = {}
        # the gain drift is net of the smoothed input level, so a level change the loop follows
        # leaves it in place
        gain_drift = signed(gain.acc + (self.track_avg >> 4), 20)
        for loop, enable, init, step, magnitude, low_limit, high_limit, sign, quantity in (
                (gain, cfg.gain_en, gain_init, gain.step, gain.mag, 0, 65535, 1, gain_drift),
                (offset, cfg.offset_en, offset_init, offset.step, offset.mag, -32768, 32767, -1,
                 offset.acc)):
            if flush or not enable:
                acc = init << 8
            elif restore:
                acc = loop.snap_old << 8
            elif self.defect:
                acc = loop.acc
            elif tick:
                acc = clamp(loop.acc + sign * step, low_limit, high_limit)
            else:
                acc = loop.acc

            in_window = magnitude <= cfg.lock_window
            lock, count = loop.lock, loop.count
            if flush or not enable or disable_d:
                lock, count = 0, 0
            elif defect_d or self.defect:
                pass
            elif tick and in_window != bool(loop.lock):
                if count == 3:
                    lock, count = 1 - lock, 0
                else:
                    count += 1
            elif tick:
                count = 0

            if flush:
                snap_new = snap_old = init
            elif disable_d:
                snap_new = snap_old = loop.code
            elif snap_tick and not defect_d and not self.defect:
                snap_new, snap_old = loop.code, loop.snap_new
            else:
                snap_new, snap_old = loop.snap_new, loop.snap_old

            if flush:
                avg = init << 8
            elif not self.arm:
                avg = quantity
            elif tick and not defect_d and not self.defect:
                avg = loop.avg + (loop.diff >> cfg.slow_avg_shift)
            else:
                avg = loop.avg
            diff = 0 if flush else signed(quantity - loop.avg, 21)
            dev = 0 if flush else min(abs(loop.diff) >> 8, 255)
            updates[id(loop)] = (acc, lock, count, snap_new, snap_old, avg, diff, dev)

        # arming state
        if flush:
            arm, hold_count = 0, 0
        elif disable_d:
            arm, hold_count = 0, 0
        elif arm_d:
            arm, hold_count = 1, 0
        elif self.arm and not (gain.lock and offset.lock):
            arm, hold_count = 0, 0
        elif count_d:
            arm, hold_count = self.arm, self.hold_count + 1
        else:
            arm, hold_count = self.arm, self.hold_count

        # off-track hold budget
        if flush:
            track_count, track_mute = 0, 0
        elif mute_d:
            track_count, track_mute = 0, 1
        elif track_back:
            track_count, track_mute = 0, 0
        elif track_count_d:
            track_count, track_mute = self.track_count + 1, self.track_mute
        else:
            track_count, track_mute = self.track_count, self.track_mute

        # blanking of the steered tests
        if self.defect and not defect_d:
            blank = 2
        elif snap_tick and self.blank:
            blank = self.blank - 1
        else:
            blank = self.blank

        # commit
        for loop, step, magnitude in ((gain, gain_step, gain_mag), (offset, offset_step, centre_mag)):
            (loop.acc, loop.lock, loop.count, loop.snap_new, loop.snap_old, loop.avg, loop.diff,
             loop.dev) = updates[id(loop)]
            loop.step = 0 if flush else step
            loop.mag = 0 if flush else magnitude
        warm = self.warm or (self.cycle >> (6 + m)) != 0
        self.target_db = target_db
        self.drop_clear = 2 * max(cfg.dropout_thr - cfg.dropout_hyst, 0)
        self.track_clear = 2 * (cfg.offtrack_thr + cfg.offtrack_hyst)
        self.centre_clear = max(cfg.centre_win - cfg.offtrack_hyst, 0)
        self.drift_clear = max(cfg.drift_win - cfg.offtrack_hyst, 0)
        self.hold_limit = max(cfg.drift_hold_limit, 1) - 1

        if flush:
            self.clear_registers()
            self.gain_lag1 = self.gain_lag2 = self.gain_ref = gain_init
            return out

        self.signal = int(bool(self.signal or (active and not quiet)))
        self.quiet = quiet
        if restart:
            self.cycle, self.warm = 0, 0
        else:
            self.cycle = (self.cycle + 1) & 0xFFFFF
            self.warm = int(bool(warm))
        self.hi, self.lo = max(x0, x1), min(x0, x1)
        self.peak, self.bottom = signed(peak, 16), signed(bottom, 16)
        self.span, self.sum = span, total
        self.env_db, self.gain_err = env_db, gain_err
        self.gain_lag1, self.gain_lag2, self.gain_ref = gain_lag1, gain_lag2, gain_ref
        self.pair = [pair] + self.pair[:3]
        self.bit, self.amp, self.short = bit, amp, short
        self.amp_avg, self.short_avg, self.pick = amp_avg, short_avg, pick
        self.centre_diff, self.centre_avg = centre_diff, centre_avg
        self.short_log, self.short_level, self.drop_rel = short_log, short_level, drop_rel
        self.track_diff, self.track_avg = track_diff, track_avg
        self.drop_held = int(held)
        self.catch, self.catch_count, self.catch_sum = catch, catch_count, catch_sum
        self.catch_check, self.catch_low, self.catch_target = catch_check, catch_low, catch_target
        self.drop_run = drop_run
        self.dropout, self.track, self.centre_flag, self.drift = dropout, track, centre_flag, drift
        self.start = int(bool(defect_d and not self.defect))
        self.defect = defect_d
        self.disable = int(bool(disable_d))
        self.arm, self.hold_count = int(bool(arm)), hold_count
        self.blank = blank
        self.settle = settle
        self.track_count, self.track_mute = track_count, track_mute
        return out

