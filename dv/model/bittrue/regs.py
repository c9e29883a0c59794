from .common import signed
from .detector import SovaCfg, Target
from .fe_ctrl import FeCfg
from .framer import FrameCfg
from .posteq import LmsCfg
from .timing import TimingCfg
from .xtc import NEIGHBOURS, XtcCfg
from .xtc import TAPS as XTC_TAPS

RESET = {
    0x008: 0x0000_0000,
    0x020: 0x1860_8223,
    0x024: 0x0000_7262,
    0x028: 0x0000_1C2B,
    0x02C: 0x2030_04A0,
    0x030: 0x0020_082F,
    0x034: 0x0000_5040,
    0x040: 0x0004_0003,
    0x044: 0x0C09_0502,
    0x048: 0x0D80_8006,
    0x04C: 0x0080_0580,
    0x050: 0x0080_0018,
    0x054: 0x0000_2060,
    0x060: 0x0002_0043,
    0x064: 0x0014_0401,
    0x068: 0x1C08_10A2,
    0x0C0: 0xFF1C_7C3C,
    0x0C4: 0xFFFF_FFFF,
    0x0C8: 0x0443_2001,
    0x0CC: 0x0000_0040,
}

for tap in range(11):
    RESET[0x080 + 4 * tap] = 0x4000 if tap == 5 else 0

BEAM_RESET = {0x010: 0x0080, 0x014: 0x0800}

XTC_CTRL = 0x400
XTC_SKEW = 0x404
XTC_TAP = 0x500
XTC_RESET = {XTC_CTRL: 0x0014_0400, XTC_SKEW: 0x0000}
XTC_MASKS = {XTC_CTRL: 0x001F_1F03, XTC_SKEW: 0x1F1F}
CANCELLER_BEAMS = 4

IDLE_ONLY = (0x034, 0x060, 0x068, 0x0C0, 0x0C4, 0x0C8, 0x0CC)


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def byte_mask(strobes):
    return sum(0xFF << (8 * i) for i in range(4) if (strobes >> i) & 1)


def merge(old, data, strobes):
    mask = byte_mask(strobes)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


class RegisterFile:
    """Register values as the units of one beam see them."""

    def __init__(self, beam=0, built_beams=1):
        self.beam = beam
        self.built_beams = built_beams
        self.built_mask = (1 << built_beams) - 1
        self.cal_busy = 0
        self.xtc_owned = 0
        self.globals = dict(RESET)
        self.beam_regs = dict(BEAM_RESET)
        if self.canceller:
            self.beam_regs.update(XTC_RESET)

    @property
    def canceller(self):
        """nrc_rdc4 holds a canceller in every beam, nrc_rdc1 none."""
        return self.built_beams == CANCELLER_BEAMS

    def neighbour_built(self, neighbour):
        other = self.beam - 1 if neighbour == 0 else self.beam + 1
        return 0 <= other < self.built_beams

    def refused(self, address):
        """True for an RW-I write while a built beam is enabled or calibration is busy."""
        if address >> 12 or (address & 0xFFF) not in IDLE_ONLY:
            return False
        running = field(self.g(0x008), 8, 4) & self.built_mask
        return bool(running or self.cal_busy)

    def write(self, address, data, strobes=0xF):
        """Applies one write; returns ('shadow', k, value, strobes), ('swap', cutoff),
        ('xtc_tap', j, m, value, strobes), ('refused',) or None. The shadow and tap values are
        the written data, which the caller merges with the unit's value under the strobes."""
        window = address >> 12
        offset = address & 0xFFF
        if self.refused(address):
            return ("refused",)
        if window == 0:
            if offset in self.globals:
                self.globals[offset] = merge(self.globals[offset], data, strobes)
            return None
        if window != self.beam + 1:
            return None
        if 0x100 <= offset <= 0x180 and offset % 4 == 0:
            return ("shadow", (offset - 0x100) // 4, data & 0x3FF, strobes)
        if offset == 0x014:
            # the swap bit reads 0, so a write without byte 0 never swaps
            data = merge(self.beam_regs[0x014], data, strobes)
            self.beam_regs[0x014] = data & 0xF00
            if data & 1:
                return ("swap", field(data, 8, 4))
            return None
        if offset in (0x008, 0x010):
            self.beam_regs[offset] = merge(self.beam_regs.get(offset, 0), data, strobes)
        if not self.canceller:
            return None
        if offset in XTC_MASKS:
            # subtract and adapt belong to a running calibration sequencer
            if offset == XTC_CTRL and self.xtc_owned:
                return ("refused",)
            self.beam_regs[offset] = merge(self.beam_regs[offset], data, strobes) & XTC_MASKS[offset]
            return None
        neighbour, slot = divmod(offset - XTC_TAP, 0x20)
        if (0 <= neighbour < NEIGHBOURS and slot % 4 == 0 and slot // 4 < XTC_TAPS
                and self.neighbour_built(neighbour)):
            return ("xtc_tap", neighbour, slot // 4, data & 0xFFFF, strobes)
        return None

    def set_xtc_enables(self):
        """subtract and adapt as the calibration sequencer sets them at the end of a run."""
        if self.canceller:
            self.beam_regs[XTC_CTRL] |= 0x3

    def xtc(self):
        if not self.canceller:
            return None
        ctrl, skew = self.beam_regs[XTC_CTRL], self.beam_regs[XTC_SKEW]
        return XtcCfg(subtract=field(ctrl, 0, 1), adapt=field(ctrl, 1, 1),
                      mu_shift=field(ctrl, 8, 5), leak_shift=field(ctrl, 16, 5),
                      skew=[field(skew, 0, 5), field(skew, 8, 5)])

    def g(self, offset):
        return self.globals[offset]

    @property
    def mode(self):
        return field(self.g(0x008), 0, 1)

    @property
    def beam_enable(self):
        return field(self.g(0x008), 8 + self.beam, 1)

    def fe(self):
        ctrl, gain, drop, track, defect, quiet = (
            self.g(a) for a in (0x020, 0x024, 0x028, 0x02C, 0x030, 0x034))
        return FeCfg(
            gain_en=field(ctrl, 0, 1), offset_en=field(ctrl, 1, 1), loop_decim=field(ctrl, 4, 3),
            attack_shift=field(ctrl, 8, 4), decay_shift=field(ctrl, 12, 4),
            agc_target=field(ctrl, 16, 8), lock_window=field(ctrl, 24, 8),
            gain_acq_shift=field(gain, 0, 4), gain_trk_shift=field(gain, 4, 4),
            offset_acq_shift=field(gain, 8, 4), offset_trk_shift=field(gain, 12, 4),
            dropout_thr=field(drop, 0, 8), dropout_hyst=field(drop, 8, 4),
            dropout_win_shift=field(drop, 12, 3),
            offtrack_thr=field(track, 0, 8), offtrack_hyst=field(track, 8, 4),
            centre_win=field(track, 16, 8), drift_win=field(track, 24, 8),
            defect_mask=field(defect, 0, 4), snap_shift=field(defect, 4, 4),
            slow_avg_shift=field(defect, 8, 4), drift_hold_limit=field(defect, 16, 8),
            quiet_set=field(quiet, 0, 8), quiet_clear=field(quiet, 8, 8))

    def fe_init(self):
        value = self.beam_regs[0x010]
        return field(value, 0, 8), signed(field(value, 8, 8), 8)

    def peq(self):
        value = self.g(0x050)
        return field(value, 0, 6), field(value, 16, 10)

    def timing(self):
        ctrl, gain, lock, track = self.g(0x040), self.g(0x044), self.g(0x048), self.g(0x04C)
        settle = self.g(0x054)
        return TimingCfg(
            timing_en=field(ctrl, 0, 1), fd_en=field(ctrl, 1, 1), exp_phase=field(ctrl, 8, 8),
            pd_amp_thr=field(ctrl, 16, 8),
            kp_acq_shift=field(gain, 0, 5), kp_trk_shift=field(gain, 8, 5),
            ki_acq_shift=field(gain, 16, 5), ki_trk_shift=field(gain, 24, 5),
            fd_win_shift=field(lock, 0, 4), fd_lock_thr=field(lock, 8, 8),
            ph_lock_thr=field(lock, 16, 8), favg_shift=field(lock, 24, 4),
            ph_exit_thr=field(track, 0, 8), ph_exit_shift=field(track, 8, 4),
            fd_grid_thr=field(track, 16, 8), reacq_level=field(track, 24, 6),
            reacq_confirm=field(track, 12, 1), settle_en=field(settle, 0, 1),
            settle_shift=field(settle, 4, 4), settle_thr=field(settle, 8, 8))

    def target(self):
        value = self.g(0x060)
        return Target(tap_a=field(value, 0, 4), tap_b=field(value, 4, 4), tap_c=field(value, 8, 4),
                      five_tap=field(value, 16, 1), min_run3=field(value, 17, 1))

    def lms(self):
        value = self.g(0x064)
        init = [field(self.g(0x080 + 4 * k), 0, 16) for k in range(11)]
        return LmsCfg(lms_en=field(value, 0, 1), mu_shift=field(value, 8, 5),
                      leak_shift=field(value, 16, 5), coef_init=init)

    def sova(self):
        value = self.g(0x068)
        return SovaCfg(llr_scale=field(value, 0, 4), guard_pre=field(value, 8, 6),
                       guard_post=field(value, 16, 6), fade_rise=field(value, 4, 4),
                       fade_level=field(value, 24, 6))

    def frame(self):
        ctrl = self.g(0x0C8)
        return FrameCfg(enable=field(ctrl, 0, 1), sync_pattern=self.g(0x0C0),
                        sync_mask=self.g(0x0C4), sync_len=field(ctrl, 8, 6),
                        err_tol=field(ctrl, 16, 4), window=field(ctrl, 20, 3),
                        loss_limit=field(ctrl, 24, 4), frame_beats=field(self.g(0x0CC), 0, 8))
