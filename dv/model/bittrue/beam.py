from collections import deque
from dataclasses import dataclass, replace

from . import detector as detector_model
from . import framer as framer_model
from .fe_ctrl import FeCtrl
from .head_freq import HfFrame
from .outbuf import Outbuf
from .posteq import Posteq
from .preeq import Preeq
from .regs import RegisterFile, merge
from .timing import Timing
from .xtc import CancellerPath, NeighbourPort, TapWrite
from . import xtc as xtc_model


class DetectorCycles:
    def __init__(self, latency=None):
        """latency is None when the detector counts its strobes on eq_i, or the strobe count
        L between a tick and the bit it releases when it counts on the canceller's tick_o."""
        self.latency = latency
        self.model = None
        self.scheduled_bits = {}
        self.scheduled_tentative = {}
        self.ticks = 0

    def step(self, t, eq, flush, target, cfg, reacquire=0, tick=0):
        bit = self.scheduled_bits.pop(t, None)
        tentative = self.scheduled_tentative.pop(t, None)
        if self.model is None:
            self.model = detector_model.Detector(target, cfg)
        if flush:
            self.model = detector_model.Detector(target, cfg)
            self.scheduled_bits = {}
            self.scheduled_tentative = {}
            self.ticks = 0
            return bit, tentative
        if eq.valid:
            model = self.model
            before = len(model.tentative)
            model.push(eq.sample, eq.defect, reacquire)
            for index in range(before, len(model.tentative)):
                delay = 12 if index % 2 == 0 else 13
                self.scheduled_tentative[t + delay] = model.tentative[index]
            count = len(model.samples)
            if self.latency is None and count > detector_model.DETECT_LATENCY:
                bits = model.soft_bits()
                self.scheduled_bits[t + detector_model.OUTPUT_DELAY] = bits[count - 1 - detector_model.DETECT_LATENCY]
        if self.latency is not None and tick:
            if self.ticks >= self.latency:
                bits = self.model.soft_bits()
                self.scheduled_bits[t + detector_model.OUTPUT_DELAY] = bits[self.ticks - self.latency]
            self.ticks += 1
        return bit, tentative

    def tentative(self, t):
        """Decision on tentative_o in cycle t, which the post-equalizer takes in the same cycle."""
        return self.scheduled_tentative.get(t)


def grid_confirmed(state, sync_found, enable, realign=0, slip=0, confirm=0):
    """grid of the reacquisition flag from the framer's status_o and enable of one cycle, and
    TIM_TRACK.reacq_confirm, with which a realignment or a slip confirms no grid."""
    mark = sync_found and not (confirm and (realign or slip))
    return int(bool(mark or state == framer_model.SEARCH or not enable))


class ReacquireFlag:
    """reacquire_q of the beam: set by a loss of phase lock, a front-end disable or a high LMS
    error, cleared once every enabled loop is locked and the framer has since confirmed its
    grid."""

    def __init__(self):
        self.phase_lock = 0
        self.grid_seen = 0
        self.value = 0

    def step(self, clear, gain_lock, offset_lock, phase_lock, drift_disable, gain_en=1,
             offset_en=1, timing_en=1, error_high=0, grid=1):
        """Takes the signals of one cycle and returns reacquire_q of that cycle."""
        value = self.value
        if clear:
            self.phase_lock = 0
            self.grid_seen = 0
            self.value = 0
            return value
        lost = self.phase_lock and not phase_lock and timing_en
        locked = ((gain_lock or not gain_en) and (offset_lock or not offset_en)
                  and (phase_lock or not timing_en))
        if lost or drift_disable or error_high:
            self.grid_seen = 0
            self.value = 1
        elif locked and self.grid_seen:
            self.value = 0
        elif locked:
            self.grid_seen = int(bool(grid))
        else:
            self.grid_seen = 0
        self.phase_lock = int(bool(phase_lock))
        return value


FADE_AVG_SHIFT = 6
FADE_BASE_SHIFT = 12
FADE_MAG_MAX = 63
REACQ_AVG_SHIFT = 4
LARGE_WINDOW = 32
LARGE_COUNT = 6
NEAR_COUNT = 3
DENSE_WINDOW = 16
DENSE_COUNT = 8
PHASE_SHIFT = 1
PHASE_LIMIT = 512
NOISE_SHIFT = 6
NOISE_START = 1024 << NOISE_SHIFT
NOISE_QUIET = 256 << NOISE_SHIFT


class FadeFlag:
    """fade_o of the beam: the short average of the LMS error magnitude at or above
    SOVA.fade_level while the gain code stands SOVA.fade_rise or more above its baseline."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.magnitude_valid = 0
        self.magnitude = 0
        self.average = 0
        self.base_valid = 0
        self.base = 0
        self.gain = 0
        self.rise_threshold = 0
        self.gain_late = 0
        self.entry_level = 0
        self.exit_level = 0
        self.level_hit = 0
        self.enabled = 0
        self.value = 0
        self.reacq_average = 0
        self.reacq_hit = 0
        self.large_base = 0
        self.large_level = 0
        self.large_valid = 0
        self.large = 0
        self.large_history = [0] * LARGE_WINDOW
        self.large_count = 0
        self.large_hit = 0
        self.near_level = 0
        self.near_hit = 0
        self.dense_level = 0
        self.dense = 0
        self.dense_history = [0] * DENSE_WINDOW
        self.dense_count = 0
        self.dense_hit = 0
        self.phase_valid = 0
        self.phase = 0
        self.phase_magnitude = 0
        self.phase_average = 0
        self.phase_noise = NOISE_START
        self.phase_hit = 0

    @property
    def error_high(self):
        """reacq_hit_q, large_hit_q, near_hit_q, dense_hit_q or phase_hit_q of this cycle, which
        sets the reacquisition flag."""
        return int(bool(self.reacq_hit or self.large_hit or self.near_hit or self.dense_hit
                        or self.phase_hit))

    def step(self, clear, cfg, gain_code, error, locked, unreliable, reacq_level=0, defect=0,
             phase_error=None):
        """Takes the signals of one cycle (error is the error_o value when valid, else None)
        and returns fade_o of that cycle. reacq_level is the field of TIM_TRACK, defect is
        defect_o, and phase_error is the signed phase_error_o of the timing loop when valid,
        else None."""
        value = self.value
        if clear:
            self.clear()
            self.gain = gain_code
            return value
        near_hit = int(bool(reacq_level and self.near_level
                            and self.reacq_average >= self.near_level
                            and self.large_count >= NEAR_COUNT))
        self.near_level = ((reacq_level << (REACQ_AVG_SHIFT - 2))
                           - (reacq_level >> (REACQ_AVG_SHIFT - 2)))
        self.reacq_hit = int(bool(reacq_level
                                  and self.reacq_average >= reacq_level << (REACQ_AVG_SHIFT - 2)))
        if defect or not locked:
            self.reacq_average = 0
        elif self.magnitude_valid:
            self.reacq_average += self.magnitude - (self.reacq_average >> REACQ_AVG_SHIFT)
        large_hit = int(bool(reacq_level and self.large_count >= LARGE_COUNT))
        dense_hit = int(bool(reacq_level and self.dense_count >= DENSE_COUNT))
        if defect or not locked or not self.large_level:
            self.large_valid = 0
            self.large = 0
            self.large_history = [0] * LARGE_WINDOW
            self.large_count = 0
            self.dense = 0
            self.dense_history = [0] * DENSE_WINDOW
            self.dense_count = 0
        else:
            if self.large_valid:
                self.large_count += self.large - self.large_history[0]
                self.large_history = self.large_history[1:] + [self.large]
                self.dense_count += self.dense - self.dense_history[0]
                self.dense_history = self.dense_history[1:] + [self.dense]
            self.large_valid = self.magnitude_valid
            self.large = int(4 * self.magnitude >= self.large_level)
            self.dense = int(4 * self.magnitude >= self.dense_level)
        self.large_level = self.large_base + (reacq_level >> 3)
        self.large_base = reacq_level + (reacq_level >> 1)
        self.dense_level = reacq_level + (reacq_level >> 2) + (reacq_level >> 3)
        self.large_hit = large_hit
        self.near_hit = near_hit
        self.dense_hit = dense_hit
        limit = PHASE_LIMIT << PHASE_SHIFT
        self.phase_hit = int(bool(reacq_level and self.phase_noise < NOISE_QUIET
                                  and abs(self.phase_average) >= limit))
        if defect or not locked:
            self.phase_average = 0
            self.phase_noise = NOISE_START
        elif self.phase_valid:
            self.phase_average += self.phase - (self.phase_average >> PHASE_SHIFT)
            if not unreliable:
                self.phase_noise += self.phase_magnitude - (self.phase_noise >> NOISE_SHIFT)
        self.phase_valid = int(phase_error is not None)
        if phase_error is not None:
            self.phase = _signed(phase_error, 12)
            self.phase_magnitude = abs(self.phase)
        base_load = not self.base_valid and locked and not unreliable
        base_update = (self.base_valid and self.magnitude_valid and not self.value
                       and not unreliable)
        self.value = int(bool(self.enabled and self.level_hit
                              and self.gain_late >= self.rise_threshold))
        self.enabled = int(bool(self.base_valid and cfg.fade_level))
        level = self.exit_level if value else self.entry_level
        self.level_hit = int(self.average >= level)
        self.entry_level = (cfg.fade_level << (FADE_AVG_SHIFT - 2)) - (cfg.fade_level << (FADE_AVG_SHIFT - 5))
        self.exit_level = (cfg.fade_level << (FADE_AVG_SHIFT - 2)) - (cfg.fade_level << (FADE_AVG_SHIFT - 4))
        self.gain_late = self.gain
        self.rise_threshold = (self.base >> FADE_BASE_SHIFT) + cfg.fade_rise
        if base_load:
            self.base_valid = 1
            self.base = self.gain << FADE_BASE_SHIFT
        elif base_update:
            self.base += self.gain - (self.base >> FADE_BASE_SHIFT)
        if unreliable or (value and not locked):
            pass
        elif not locked:
            self.average = 0
        elif self.magnitude_valid:
            self.average += self.magnitude - (self.average >> FADE_AVG_SHIFT)
        self.gain = gain_code
        self.magnitude_valid = int(error is not None)
        if error is not None:
            self.magnitude = min(abs(error), FADE_MAG_MAX)
        return value


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class FramerCycles:
    def __init__(self):
        self.model = None
        self.pipeline = deque()
        self.queue = deque()
        self.last_out = None
        self.sent = 0
        self.search_en = 0

    def step(self, t, soft_bit, flush, cfg, search_en=1):
        """search_en is the sync search enable on the framer's port in cycle t, which the
        framer registers, so a step in cycle t sees the value of cycle t - 1."""
        if self.model is None:
            self.model = framer_model.Framer(cfg)
        model = self.model
        model.cfg = cfg
        while self.pipeline and self.pipeline[0][0] == t:
            _, item = self.pipeline.popleft()
            if item is None:
                model.clear(t)
            else:
                model.step(*item, cycle=t, search_en=self.search_en)
        self.search_en = int(bool(search_en))
        if flush or not cfg.enable:
            self.pipeline.append((t + framer_model.DETECT_CYCLES, None))
        elif soft_bit is not None:
            self.pipeline.append((t + framer_model.DETECT_CYCLES,
                                  (soft_bit.bit, soft_bit.llr, soft_bit.erasure, soft_bit.defect)))
        while self.sent < len(model.beats):
            beat = model.beats[self.sent]
            appear = beat.cycle + framer_model.SEND_CYCLES
            if self.queue:
                appear = max(appear, self.queue[-1][0] + framer_model.QUEUE_SPACING)
            elif self.last_out is not None:
                appear = max(appear, self.last_out + framer_model.QUEUE_SPACING)
            self.queue.append((appear, beat))
            self.sent += 1

    def state(self):
        """Sync state on the framer's status_o, before the step of this cycle."""
        return self.model.state if self.model is not None else framer_model.SEARCH

    def events(self, t):
        """sync_found and sync_lost on the framer's status_o in cycle t, before the step of
        cycle t."""
        found = self.found_events(t)
        return found.sync_found, found.sync_lost

    def found_events(self, t):
        """Events on the framer's status_o in cycle t, before the step of cycle t."""
        if self.model is None or not self.model.events:
            return framer_model.Events()
        cycle, events = self.model.events[-1]
        return events if cycle == t else framer_model.Events()

    def output(self, t):
        if self.queue and self.queue[0][0] == t:
            self.last_out = t
            return self.queue.popleft()[1]
        return None


@dataclass
class CycleResult:
    gain_code: int
    offset_code: int
    cutoff_code: int
    defect: int
    accepted: object
    strobe: object = None
    eq: object = None
    status: dict = None
    peq: object = None
    phase_error: object = None
    beat: object = None
    cancelled: object = None
    hf_beam: object = None
    hf_frame: object = None


class Beam:
    """One beam from the ADC port to the stream, for replay of testbench traces."""

    def __init__(self, registers=None):
        self.registers = registers or RegisterFile()
        self.adc_register = (0, 0)
        self.fe = FeCtrl()
        self.preeq = Preeq()
        self.timing = Timing(phasor=self.registers.built_beams > 1)
        self.canceller = CancellerPath() if self.registers.canceller else None
        self.posteq = Posteq(external_error=self.canceller is not None)
        latency = None
        if self.canceller is not None:
            latency = detector_model.DETECT_LATENCY + xtc_model.MAIN_DELAY + xtc_model.PIPE_DEPTH
        self.detector = DetectorCycles(latency)
        self.neighbour_o = NeighbourPort()
        self.pending_tap_write = None
        self.reacquire = ReacquireFlag()
        self.fade = FadeFlag()
        self.lms_adapt = 0
        self.framer = FramerCycles()
        self.outbuf = Outbuf()
        self.cycle = 0
        self.pending_write = None
        self.pending_swap = None
        self.eq = None
        self.soft_bit = None
        self.beat = None
        self.strobe = None
        self.settings = None
        self.beam_flush = True
        self.timing_shown = self.timing.status()

    def register_settings(self):
        """Settings from the register bank in this cycle, before any owner takes a field."""
        regs = self.registers
        if self.settings is None:
            self.settings = {
                "enable": regs.beam_enable, "fe": regs.fe(), "fe_init": regs.fe_init(),
                "peq": regs.peq(), "timing": regs.timing(), "target": regs.target(),
                "lms": regs.lms(), "sova": regs.sova(), "frame": regs.frame(), "mode": regs.mode,
                "xtc": regs.xtc()}
        return self.settings

    def step(self, adc, tready=1, writes=(), control=None, neighbours=None, hf=None):
        """One core cycle with adc on the port; writes are (address, data) or (address, data,
        strobes) executed this cycle. control holds the effective beam enable, loop enables,
        shadow write and swap request of a calibration sequencer in place of the registers,
        and whether it owns the canceller enables. neighbours are the neighbour_i ports of the
        canceller, absent when not given. hf is hf_i of the timing loop, zero when not given."""
        t = self.cycle
        regs = self.registers
        settings = self.register_settings()
        coef_write, swap = self.pending_write, self.pending_swap
        if control is not None:
            loops = control["loops"]
            settings = dict(settings)
            settings["enable"] = control["enable"]
            settings["fe"] = replace(settings["fe"], gain_en=loops.gain, offset_en=loops.offset)
            settings["timing"] = replace(settings["timing"], timing_en=loops.timing, fd_en=loops.fd)
            settings["lms"] = replace(settings["lms"], lms_en=loops.lms)
            coef_write, swap = control["coef_write"], control["swap"]
            if control.get("xtc_owned") and settings["xtc"] is not None:
                settings["xtc"] = replace(settings["xtc"], subtract=0, adapt=0)
        flush = self.beam_flush
        fe_cfg = settings["fe"]
        gain_init, offset_init = settings["fe_init"]
        afe_latency, settle_span = settings["peq"]
        mode = self.preeq.mode

        fe_out = self.fe.step(self.adc_register, flush=flush, cfg=fe_cfg, gain_init=gain_init,
                              offset_init=offset_init, mode=mode)
        peq_out = self.preeq.step(self.adc_register, defect=fe_out.defect, flush=flush,
                                  afe_latency=afe_latency, settle_span=settle_span,
                                  mode_req=settings["mode"], coef_write=coef_write, swap=swap)
        downstream_flush = flush or peq_out.mode_flush
        hold_defect = fe_out.defect
        hold_settle = peq_out.settle
        strobe, phase_error, _, _, timing_status = self.timing.step(
            peq_out.lanes, hold_defect=hold_defect, hold_settle=hold_settle,
            flush=downstream_flush, cfg=settings["timing"], hf=hf)
        self.timing_shown = timing_status
        strobe_seen = int(bool(peq_out.lanes.valid and not downstream_flush
                               and self.timing.word_strobes
                               and self.timing.word_strobes[-1] is not None))
        target = settings["target"]
        target_taps = (target.tap_a, target.tap_b, target.tap_c)
        canceller = self.canceller
        tentative = self.detector.tentative(t)
        external_error = canceller.error() if canceller is not None else None
        equalized, _ = self.posteq.step(
            strobe=(strobe.sample, strobe.defect) if strobe is not None else None,
            tentative=tentative, hold_defect=hold_defect, hold_settle=hold_settle,
            flush=downstream_flush, cfg=settings["lms"], taps=target_taps,
            five_tap=target.five_tap, error=external_error, adapt=self.lms_adapt)
        eq, tick, lms_error = equalized, 0, self.posteq.error
        if canceller is not None:
            nco_strobe = None
            if peq_out.lanes.valid and not downstream_flush:
                nco_strobe = self.timing.word_strobes[-1]
            tap_write, self.pending_tap_write = self.pending_tap_write or TapWrite(), None
            xtc_out = canceller.step(
                downstream_flush, settings["xtc"], tap_write, hold_defect, hold_settle,
                peq_out.lanes.mode, nco_strobe, neighbours or [NeighbourPort(), NeighbourPort()],
                equalized, tentative, target_taps, target.five_tap, self.lms_adapt)
            eq, tick = xtc_out.eq, xtc_out.tick
            lms_error = xtc_out.error if xtc_out.error_valid else None
        timing_en = settings["timing"].timing_en
        lost = self.reacquire.phase_lock and not timing_status["phase_lock"] and timing_en
        reacquire_set = lost or fe_out.drift_disable
        framer_state = self.framer.state()
        found = self.framer.found_events(t)
        hf_frame = HfFrame(active=int(not downstream_flush),
                           strobe=strobe_seen, mark=found.window_mark,
                           lost=int(bool(found.miss_counted or found.slip or found.realign
                                         or found.sync_lost)))
        grid = grid_confirmed(framer_state, found.sync_found, settings["frame"].enable,
                              found.realign, found.slip, settings["timing"].reacq_confirm)
        reacquire = self.reacquire.step(
            downstream_flush, fe_out.gain_lock, fe_out.offset_lock, timing_status["phase_lock"],
            fe_out.drift_disable, fe_cfg.gain_en, fe_cfg.offset_en, settings["timing"].timing_en,
            error_high=self.fade.error_high, grid=grid)
        locked = ((fe_out.gain_lock or not fe_cfg.gain_en)
                  and (fe_out.offset_lock or not fe_cfg.offset_en)
                  and (timing_status["phase_lock"] or not timing_en))
        fade = self.fade.step(downstream_flush, settings["sova"], fe_out.gain_code & 255,
                              lms_error, locked,
                              fe_out.defect or reacquire or reacquire_set,
                              settings["timing"].reacq_level, fe_out.defect, phase_error)
        self.lms_adapt = int(bool(locked and not reacquire and not fade
                                  and not downstream_flush))
        soft_bit, _ = self.detector.step(t, eq, downstream_flush, target, settings["sova"],
                                         int(bool(reacquire or fade)), tick)
        beat = self.framer.output(t)
        search_en = timing_status["phase_lock"] or not settings["timing"].timing_en
        self.framer.step(t, soft_bit, downstream_flush, settings["frame"], search_en)
        framer_beat = beat
        if beat is not None:
            beat = _beat_for_outbuf(beat)
        accepted, _ = self.outbuf.step(beat, tready)
        status = {"gain_lock": fe_out.gain_lock, "offset_lock": fe_out.offset_lock,
                  "freq_lock": timing_status["freq_lock"], "phase_lock": timing_status["phase_lock"],
                  "sync_locked": int(framer_state == framer_model.LOCKED),
                  "swap_pending": peq_out.swap_pending}

        # register writes reach the units one cycle later
        self.pending_write = None
        self.pending_swap = None
        for address, data, *strobes in writes:
            self.settings = None
            action = regs.write(address, data, *strobes)
            if action and action[0] == "shadow":
                _, index, value, byte_strobes = action
                if byte_strobes != 0xF and index < len(self.preeq.banks[0]):
                    shadow = self.preeq.banks[1 - self.preeq.bank][index] & 0x3FF
                    value = merge(shadow, value, byte_strobes) & 0x3FF
                self.pending_write = (index, value)
            elif action and action[0] == "swap":
                self.pending_swap = action[1]
            elif action and action[0] == "xtc_tap" and canceller is not None:
                _, neighbour, index, value, byte_strobes = action
                tap = canceller.out.coef[neighbour][index] & 0xFFFF
                self.pending_tap_write = TapWrite(1, neighbour, index,
                                                  merge(tap, value, byte_strobes) & 0xFFFF)
        self.neighbour_o = NeighbourPort(peq_out.lanes, int(not downstream_flush),
                                         timing_status["phase_lock"], peq_out.settle)
        self.adc_register = adc
        self.beam_flush = not settings["enable"]
        self.cycle += 1
        return CycleResult(fe_out.gain_code & 255, fe_out.offset_code & 255, peq_out.cutoff,
                           fe_out.defect, accepted, strobe, equalized, status, peq_out,
                           phase_error, framer_beat, eq if canceller is not None else None,
                           self.timing.hf_out, hf_frame)


@dataclass
class _OutbufBeat:
    data: int
    user: int
    last: int


def _beat_for_outbuf(beat):
    return _OutbufBeat(beat.data, beat.user, beat.last)
