from . import detector
from . import xtc
from .beam import Beam
from .head_freq import (HF_CTRL, HF_CTRL_RESET, HF_CTRL_WRITABLE, HF_FREQ, HF_PULL,
                        HF_PULL_RESET, HF_PULL_WRITABLE, HF_SHARED, HF_STATUS, HeadFreq, hf_cfg,
                        hf_read)
from .calseq import PRESETS, TAPS, BeamStatus, CalConfig, CalInputs, Calseq, LoopEnable
from .qmon import Qmon, Taps
from .regs import RegisterFile, field, merge
from .xtc import NeighbourPort

CAL_CTRL = 0x100
QM_CTRL = 0x140
QM_HIST_SEL = 0x14C
PRESET_BASE = 0x800
PRESET_CUTOFF = 0x90

CORE_RESET = {
    CAL_CTRL: 0x0000_0000,
    0x108: 0x0080_00C0,
    0x10C: 0x00B4_0140,
    0x110: 0x4000_0884,
    0x114: 0x0000_0200,
    0x118: 0x0200_0001,
    QM_CTRL: 0x0000_0A00,
    QM_HIST_SEL: 0x0000_0000,
}


class Core:
    """Every beam of a build with the shared calibration sequencer and quality monitor."""

    def __init__(self, built_beams=1):
        self.built_beams = built_beams
        self.beams = [Beam(RegisterFile(beam, built_beams)) for beam in range(built_beams)]
        self.calseq = Calseq(built_beams)
        self.qmon = Qmon(built_beams)
        self.registers = dict(CORE_RESET)
        self.presets = [[[256] + [0] * (TAPS - 1), 8] for _ in range(PRESETS)]
        self.head_freq = None
        if built_beams > 1:
            self.head_freq = HeadFreq(built_beams)
            self.registers[HF_CTRL] = HF_CTRL_RESET
            self.registers[HF_PULL] = HF_PULL_RESET
        self.start = 0
        self.abort = 0
        self.qm_start = 0

    @property
    def detect_latency(self):
        """BUILD.detect_latency: the canceller of nrc_rdc4 adds its main delay and pipeline."""
        latency = detector.DETECT_LATENCY
        if self.beams[0].registers.canceller:
            latency += xtc.MAIN_DELAY + xtc.PIPE_DEPTH
        return latency

    def build_word(self):
        """BUILD without the framer delay field."""
        return self.built_beams | self.detect_latency << 8

    def cal_config(self):
        gain, timing, lms = (self.registers[a] for a in (0x108, 0x10C, 0x110))
        sweep = self.registers[0x118]
        return CalConfig(
            tmo_gain=field(gain, 0, 16), tmo_offset=field(gain, 16, 16),
            tmo_freq=field(timing, 0, 16), tmo_phase=field(timing, 16, 16),
            tmo_lms=field(lms, 0, 16), tmo_measure=field(lms, 16, 16),
            settle=field(self.registers[0x114], 0, 16), preset_mask=field(sweep, 0, 8),
            cutoff_mask=field(sweep, 8, 16), retries=field(sweep, 24, 4))

    def cal_inputs(self):
        regs = self.beams[0].registers
        fe, timing, lms = regs.fe(), regs.timing(), regs.lms()
        ctrl = self.registers[CAL_CTRL]
        return CalInputs(
            start=self.start, abort=self.abort, acquire=field(ctrl, 2, 1),
            sweep=field(ctrl, 3, 1), beam_mask=field(ctrl, 8, 8), cfg=self.cal_config(),
            mode=regs.mode, beam_enable=[beam.registers.beam_enable for beam in self.beams],
            loop_enable=LoopEnable(fe.gain_en, fe.offset_en, timing.timing_en, timing.fd_en,
                                   lms.lms_en),
            coef_write=[beam.pending_write for beam in self.beams],
            swap=[beam.pending_swap for beam in self.beams],
            qm_select=field(self.registers[QM_CTRL], 4, 3), qm_start=self.qm_start,
            presets=[(list(coefficients), cutoff) for coefficients, cutoff in self.presets],
            active_coef=[list(beam.preeq.banks[beam.preeq.bank]) for beam in self.beams],
            cutoffs=[beam.preeq.cutoff for beam in self.beams])

    def step(self, adcs, readies, writes=()):
        """One core cycle; adcs and readies hold one entry per beam. Returns the cycle results
        of the beams."""
        inputs = self.cal_inputs()
        owned = self.calseq.outputs(inputs)
        aids = [None] * self.built_beams
        if self.head_freq:
            aids = self.head_freq.outputs()
            self.shown = (self.head_freq.state, self.registers[HF_CTRL], self.registers[HF_PULL])

        # the beams see the effective values of this cycle, and the neighbour ports as the
        # registers of the cycle before left them
        ports = [unit.neighbour_o for unit in self.beams]
        absent = NeighbourPort()
        results = []
        for beam, unit in enumerate(self.beams):
            control = {"enable": owned.beam_enable[beam], "loops": owned.loop_enable[beam],
                       "coef_write": owned.coef_write[beam], "swap": owned.swap[beam],
                       "xtc_owned": owned.busy}
            unit.registers.xtc_owned = owned.busy
            neighbours = [ports[beam - 1] if beam > 0 else absent,
                          ports[beam + 1] if beam + 1 < self.built_beams else absent]
            results.append(unit.step(adcs[beam], tready=readies[beam], writes=writes,
                                     control=control, neighbours=neighbours, hf=aids[beam]))

        # the head frequency unit takes the loops and framers of this cycle
        if self.head_freq:
            self.head_freq.step(hf_cfg(self.registers[HF_CTRL], self.registers[HF_PULL]),
                                self.beams[0].registers.frame().frame_beats,
                                [result.hf_beam for result in results],
                                [result.hf_frame for result in results])

        # monitor taps of every beam, then the sequencer on this cycle's status
        regs = self.beams[0].registers
        qm_ctrl = self.registers[QM_CTRL]
        taps = [_taps(result) for result in results]
        monitor = self.qmon.step(start=owned.qm_start, select=owned.qm_select,
                                 window_shift=field(qm_ctrl, 8, 4),
                                 pattern_en=field(qm_ctrl, 16, 1),
                                 sync_len=regs.frame().sync_len, min_run3=regs.target().min_run3,
                                 taps=taps, hist_bin=field(self.registers[QM_HIST_SEL], 0, 6))
        inputs.status = [BeamStatus(**result.status) for result in results]
        inputs.qm_done = monitor.done
        inputs.qm_invalid = monitor.invalid
        inputs.qm_jitter = monitor.jitter
        self.calseq.step(inputs)

        if self.calseq.finished:
            for unit in self.beams:
                unit.registers.set_xtc_enables()
                unit.settings = None

        # writes of the shared registers, with action pulses in the next cycle
        self.start = self.abort = self.qm_start = 0
        for address, data, *strobes in writes:
            self.write(address, data, strobes[0] if strobes else 0xF, owned.busy)
        return results

    def write(self, address, data, strobes, busy=0):
        if address >> 12:
            return
        offset = address & 0xFFF
        data = merge(0, data, strobes)
        if offset == CAL_CTRL:
            self.abort = field(data, 1, 1)

            # a write while busy is taken for its abort bit only
            if not busy:
                self.start = field(data, 0, 1)
                self.registers[CAL_CTRL] = merge(self.registers[CAL_CTRL], data, strobes) & 0xFF0C
        elif offset in (HF_CTRL, HF_PULL):
            if offset in self.registers and not busy:
                writable = HF_CTRL_WRITABLE if offset == HF_CTRL else HF_PULL_WRITABLE
                self.registers[offset] = merge(self.registers[offset], data, strobes) & writable
        elif offset in self.registers:
            self.registers[offset] = merge(self.registers[offset], data, strobes)
            if offset == QM_CTRL:
                self.qm_start = field(data, 0, 1)
                self.registers[QM_CTRL] &= ~1
        elif offset >= PRESET_BASE:
            preset, word = divmod(offset - PRESET_BASE, 0x100)
            if word == PRESET_CUTOFF:
                self.presets[preset][1] = merge(self.presets[preset][1], data, strobes) & 15
            elif word % 4 == 0 and word // 4 < TAPS:
                coefficients = self.presets[preset][0]
                coefficients[word // 4] = merge(coefficients[word // 4] & 0x3FF, data,
                                                strobes) & 0x3FF


    def read(self, address):
        """A register as a read executed in the last stepped cycle returns it, with the status
        of that cycle as the units showed it before their step."""
        window, offset = address >> 12, address & 0xFFF
        if window:
            status = self.beams[window - 1].timing_shown
            if offset == 0x018:
                return status["freq"] & 0xFFFFF
            if offset == 0x01C:
                return status["freq_avg"] & 0xFFFFF
        elif self.head_freq and offset == HF_CTRL:
            return self.shown[1]
        elif self.head_freq and offset == HF_PULL:
            return self.shown[2]
        elif self.head_freq and offset in (HF_STATUS, HF_FREQ, HF_SHARED):
            return hf_read(self.shown[0], offset)
        raise KeyError(f"the model does not read {address:04x}")


def _taps(result):
    # the histogram takes the detector input, the canceller output where there is one
    eq = result.cancelled if result.cancelled is not None else result.eq
    beat = result.beat
    return Taps(
        phase_valid=int(result.phase_error is not None),
        phase_error=result.phase_error or 0,
        eq_valid=int(eq is not None and bool(eq.valid)),
        eq_sample=eq.sample if eq is not None and eq.valid else 0,
        eq_defect=eq.defect if eq is not None and eq.valid else 0,
        beat_valid=int(beat is not None),
        beat_data=beat.data if beat is not None else 0,
        beat_user=beat.user if beat is not None else 0,
        defect=result.defect)
