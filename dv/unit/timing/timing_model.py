#!/usr/bin/env python3
"""Stimulus for the timing loop testbench and the outputs the bit-true timing model gives for it,
cycle by cycle."""

import argparse
import math
import random
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bittrue.preeq import Lanes  # noqa: E402
from bittrue.timing import (  # noqa: E402
    ACQUIRE, NO_AID, ONE, PULL_IN, TRACK, HfAid, Timing, TimingCfg)

CFG_FIELDS = ("timing_en", "fd_en", "exp_phase", "pd_amp_thr", "kp_acq_shift", "kp_trk_shift",
              "ki_acq_shift", "ki_trk_shift", "fd_win_shift", "fd_lock_thr", "ph_lock_thr",
              "favg_shift", "ph_exit_thr", "ph_exit_shift", "fd_grid_thr", "reacq_level",
              "settle_en", "settle_shift", "settle_thr")
HF_FIELDS = ("aid", "valid", "member", "restart", "freq", "low", "high", "shared")
HF_OUT_FIELDS = ("pull_in", "held", "at_edge", "state", "result", "result_good", "step", "acc")
ACC_LIMIT = 1 << 31
PULL_IN_LIMIT = 1 << 30
# window half-widths in integrator LSB: 256 freq LSB per unit of HF_CTRL.window
WINDOW_UNIT = 1 << 20
REMAINDER_LIMIT = 4 * ONE + 3 * ONE // 4
SAMPLE_LIMIT = 511


class Cycle:
    def __init__(self, mode, cfg):
        self.rst_n = 1
        self.flush = 0
        self.valid = 1
        self.mode = mode
        self.sample0 = 0
        self.sample1 = 0
        self.defect = 0
        self.hold_defect = 0
        self.hold_settle = 0
        self.remainder = None
        self.cfg = cfg
        self.hf = NO_AID


class Waveform:
    """Oversampled run-length-limited NRZ read-back at 4 samples per bit."""

    def __init__(self, rng, offset, amplitude, noise, min_run=3, max_run=9, level=0.0):
        self.rng = rng
        self.level = level
        self.step = (1.0 + offset) / 4.0
        self.amplitude = amplitude
        self.noise = noise
        self.min_run = min_run
        self.max_run = max_run
        self.sigma = 2.5 / (2.0 * math.sqrt(2.0 * math.log(2.0)))
        self.time = rng.random() * 8.0
        self.edges = []
        self.base = -1
        self.next_edge = 0.0

    def retune(self, offset):
        self.step = (1.0 + offset) / 4.0

    def sample(self):
        t = self.time
        self.time += self.step
        while self.next_edge < t + 20.0:
            self.next_edge += self.rng.randint(self.min_run, self.max_run)
            self.edges.append(self.next_edge)
        while self.edges and self.edges[0] < t - 20.0:
            self.edges.pop(0)
            self.base = -self.base
        value = float(self.base)
        level = self.base
        for edge in self.edges:
            value -= level * (1.0 + math.erf((t - edge) / (self.sigma * math.sqrt(2.0))))
            level = -level
        out = self.amplitude * value + self.level + self.rng.gauss(0.0, self.noise)
        return max(-SAMPLE_LIMIT - 1, min(SAMPLE_LIMIT, int(round(out))))


def default_cfg(**changes):
    cfg = TimingCfg()
    for name, value in changes.items():
        setattr(cfg, name, value)
    return cfg


def random_cfg(rng):
    return TimingCfg(timing_en=1, fd_en=rng.randint(0, 1), exp_phase=rng.randint(0, 255),
                     pd_amp_thr=rng.choice([0, 1, 4, 16, 60]),
                     kp_acq_shift=rng.randint(0, 6), kp_trk_shift=rng.randint(2, 8),
                     ki_acq_shift=rng.randint(4, 12), ki_trk_shift=rng.randint(6, 14),
                     fd_win_shift=rng.randint(3, 7), fd_lock_thr=rng.randint(0, 255),
                     ph_lock_thr=rng.randint(0, 255), favg_shift=rng.randint(3, 9),
                     ph_exit_thr=rng.randint(0, 255), ph_exit_shift=rng.randint(0, 15),
                     fd_grid_thr=rng.randint(0, 255), reacq_level=rng.randint(0, 63))


def lockable_cfg(rng):
    # gains and thresholds near the defaults, so that a read-back span can reach TRACK
    cfg = random_cfg(rng)
    cfg.fd_en = 1
    cfg.pd_amp_thr = rng.choice([0, 4, 16])
    cfg.kp_acq_shift = rng.randint(1, 3)
    cfg.kp_trk_shift = rng.randint(4, 6)
    cfg.ki_acq_shift = rng.randint(8, 10)
    cfg.ki_trk_shift = rng.randint(11, 13)
    cfg.fd_win_shift = rng.randint(5, 7)
    cfg.fd_lock_thr = rng.randint(64, 255)
    cfg.ph_lock_thr = rng.randint(100, 170)
    cfg.fd_grid_thr = rng.randint(100, 170)
    return cfg


def random_sample(rng):
    return rng.randint(-SAMPLE_LIMIT - 1, SAMPLE_LIMIT)


def fill_random(cycle, rng):
    cycle.sample0 = random_sample(rng)
    cycle.sample1 = random_sample(rng) if cycle.mode == 0 else 0
    cycle.defect = rng.randint(0, 1)


def crossing_word(cycle, rng, cfg):
    # a qualified sign change inside the word at 4x, towards the next word at 8x
    low = max(cfg.pd_amp_thr, 1)
    a = rng.randint(0, SAMPLE_LIMIT)
    b = -rng.randint(1, SAMPLE_LIMIT + 1)
    if a - b < low:
        a = SAMPLE_LIMIT
    if rng.randint(0, 1):
        a, b = b, a
    cycle.sample0 = a
    cycle.sample1 = b if cycle.mode == 0 else 0


# tests

def test_first_word(rng, mode, clear):
    cycles = []
    for episode in range(160):
        cfg = random_cfg(rng) if episode % 4 else default_cfg()
        for _ in range(rng.randint(3, 30)):
            cycle = Cycle(mode, cfg)
            fill_random(cycle, rng)
            cycle.valid = int(rng.random() < 0.9)
            cycle.hold_defect = int(rng.random() < 0.05)
            cycle.remainder = rng.randrange(REMAINDER_LIMIT) if rng.random() < 0.3 else None
            cycles.append(cycle)

        # reset or flush with random lanes, then a crossing in the first cycle after it
        for _ in range(rng.randint(1, 3)):
            cycle = Cycle(mode, cfg)
            fill_random(cycle, rng)
            cycle.valid = rng.randint(0, 1)
            cycle.remainder = rng.randrange(REMAINDER_LIMIT)
            if clear == "reset":
                cycle.rst_n = 0
                cycle.hold_defect = rng.randint(0, 1)
                cycle.hold_settle = rng.randint(0, 1)
            else:
                cycle.flush = 1
            cycles.append(cycle)
        for position in range(rng.randint(4, 12)):
            cycle = Cycle(mode, cfg)
            crossing_word(cycle, rng, cfg)
            cycle.remainder = rng.randrange(REMAINDER_LIMIT) if position < 3 else None
            cycles.append(cycle)
        for _ in range(rng.randint(10, 40)):
            cycle = Cycle(mode, cfg)
            fill_random(cycle, rng)
            cycles.append(cycle)
    return cycles


def test_random(rng, mode, aid_rng=None):
    cycles = []
    cfg = random_cfg(rng)
    hold = 0
    wave = None
    model = Timing() if aid_rng else None
    hf = NO_AID

    # a bit takes twice the cycles at 8x, so read-back spans last longer there
    slow = 1.0 if mode == 0 else 0.5
    for _ in range(30000 if mode == 0 else 45000):
        if rng.random() < (0.0003 * slow if wave else 0.002):
            cfg = lockable_cfg(rng) if wave else random_cfg(rng)
            cfg.timing_en = int(rng.random() < (0.95 if wave else 0.8))
        elif rng.random() < 0.004:
            # the ceiling and exit threshold alone, so that they also change while in TRACK
            cfg = replace(cfg, ph_exit_shift=rng.randint(0, 15), ph_exit_thr=rng.randint(64, 200))

        # random samples alternate with read-back spans on which the loop can lock
        if rng.random() < (0.0002 * slow if wave else 0.0005):
            wave = None if wave else Waveform(rng, rng.uniform(-0.02, 0.02),
                                              amplitude=rng.uniform(60.0, 200.0),
                                              noise=rng.uniform(1.0, 8.0))
            if wave:
                cfg = lockable_cfg(rng)
        cycle = Cycle(mode, cfg)
        fill_random(cycle, rng)
        cycle.valid = int(rng.random() < 0.95)
        if wave and cycle.valid:
            cycle.sample0 = wave.sample()
            cycle.sample1 = wave.sample() if mode == 0 else 0
        rate = 0.1 * slow if wave else 1.0
        if hold == 0 and rng.random() < 0.004 * rate:
            hold = rng.randint(1, 300)
        if hold:
            hold -= 1
            cycle.hold_defect = 1
        cycle.hold_settle = int(rng.random() < 0.003 * rate)
        cycle.flush = int(rng.random() < 0.001 * rate)
        cycle.rst_n = 0 if rng.random() < 0.0005 * rate else 1
        if rng.random() < 0.01:
            cycle.remainder = rng.randrange(REMAINDER_LIMIT)

        # holds are left low while the loop is cleared, where the specification gives no order
        clear = cycle.flush or not cycle.rst_n or not cfg.timing_en
        if clear:
            cycle.hold_defect = 0
            cycle.hold_settle = 0
        if aid_rng:
            # settle fields and hf_i from their own stream, near the integrator of the model
            if aid_rng.random() < 0.002:
                cfg = replace(cfg, settle_en=int(aid_rng.random() < 0.8),
                              settle_shift=aid_rng.randint(0, 15),
                              settle_thr=aid_rng.choice([0, 1, 2, 8, 32, 255]))
                cycle.cfg = cfg
            if cycle.rst_n and cycle.remainder is not None:
                model.remainder = cycle.remainder
                model.carry = 0
            truth = acc_of(wave.step * 4.0 - 1.0) if wave else None
            hf = random_aid(aid_rng, model, hf, cycle.hold_defect or cycle.hold_settle, truth)
            cycle.hf = hf
            if cycle.rst_n:
                model.step(lanes_of(cycle), hold_defect=cycle.hold_defect,
                           hold_settle=cycle.hold_settle, flush=cycle.flush, cfg=cfg, hf=hf)
            else:
                events = model.events
                model = Timing()
                model.events = events
        cycles.append(cycle)
    if aid_rng:
        require(model, load_pull_in=5, member=100, limited=10, moved=2, pending=1,
                settle_wait=1, **{"return": 5})
    return cycles


def test_reset_span(rng, mode):
    cycles = []
    for episode in range(40):
        cfg = default_cfg(favg_shift=rng.randint(3, 5), fd_en=rng.randint(0, 1))
        for _ in range(rng.randint(2, 4)):
            cycle = Cycle(mode, cfg)
            fill_random(cycle, rng)
            cycle.rst_n = 0
            cycles.append(cycle)
        held = rng.randint(0, 3) if episode % 2 else 0
        for position in range(rng.randint(300, 900)):
            cycle = Cycle(mode, cfg)
            fill_random(cycle, rng)
            cycle.hold_defect = int(position < held)
            if position == 0 and cycle.mode == 0:
                cycle.sample0 = min(abs(cycle.sample0), SAMPLE_LIMIT)
                cycle.sample1 = min(abs(cycle.sample1), SAMPLE_LIMIT)
            cycles.append(cycle)
    return cycles


def test_track(rng, mode, offset, level=0.0):
    cycles = []
    cfg = default_cfg(favg_shift=9)
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0, level=level)
    lanes = 2 if mode == 0 else 1
    total = 24000 if mode == 0 else 48000
    hold_start = total * 2 // 3
    hold_length = 400 if mode == 0 else 800
    for n in range(total):
        cycle = Cycle(mode, cfg)
        cycle.sample0 = wave.sample()
        cycle.sample1 = wave.sample() if lanes == 2 else 0
        if hold_start <= n < hold_start + hold_length:
            cycle.hold_defect = 1
        if n == hold_start + 3000:
            cycle.hold_settle = 1
        cycles.append(cycle)
    return cycles


def test_glitch(rng, mode, offset):
    # the read-back of track with one-sample glitches after some crossings, so that crossings
    # follow each other one sample apart, inside a word and across word boundaries
    cfg = default_cfg(favg_shift=9)
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
    lanes = 2 if mode == 0 else 1
    stream = [wave.sample() for _ in range(24000 if mode == 0 else 40000)]
    for index in range(1, len(stream) - 2):
        crossed = (stream[index - 1] < 0) != (stream[index] < 0)
        if crossed and rng.random() < 0.15:
            stream[index + 1] = -stream[index]
    cycles = []
    for n in range(len(stream) // lanes):
        cycle = Cycle(mode, cfg)
        cycle.sample0 = stream[lanes * n]
        cycle.sample1 = stream[lanes * n + 1] if lanes == 2 else 0
        cycles.append(cycle)
    model = Timing()
    for cycle in cycles:
        model.step(lanes_of(cycle), cfg=cycle.cfg)
    require(model, glitch=100)
    if model.state != TRACK:
        raise SystemExit("the glitched read-back did not reach TRACK")
    return cycles


def test_track_exit(rng, mode, offset):
    # lock with a wide exit threshold and a high ceiling, then a frequency step far outside
    # the tracking range takes the loop out of lock
    cycles = []
    cfg = default_cfg(favg_shift=9, ph_exit_thr=150, ph_exit_shift=8)
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
    lanes = 2 if mode == 0 else 1
    total = 30000 if mode == 0 else 60000
    step_at = total // 3
    for n in range(total):
        if n == step_at:
            wave.retune(-0.06 if offset > 0 else 0.06)
        cycle = Cycle(mode, cfg)
        cycle.sample0 = wave.sample()
        cycle.sample1 = wave.sample() if lanes == 2 else 0
        cycles.append(cycle)
    return cycles


def test_track_entry(rng, mode, offset):
    # enter TRACK with a ceiling above 31 and step the read-back 8 % away for 600 bits 40 cycles
    # later; a counter loaded with the ceiling keeps TRACK through the step, where one that
    # entered at 31 would fall to 0
    cfg = default_cfg(favg_shift=9, ph_exit_shift=10 if mode == 0 else 7)
    lanes = 2 if mode == 0 else 1
    total = 16000 if mode == 0 else 32000
    burst = 600 * 4 // lanes
    wave_seed = rng.randrange(1 << 30)

    def readback(step_at):
        wave = Waveform(random.Random(wave_seed), offset, amplitude=120.0, noise=4.0)
        cycles = []
        for n in range(total):
            if n == step_at:
                wave.retune(-0.06 if offset > 0 else 0.06)
            elif n == step_at + burst:
                wave.retune(offset)
            cycle = Cycle(mode, cfg)
            cycle.sample0 = wave.sample()
            cycle.sample1 = wave.sample() if lanes == 2 else 0
            cycles.append(cycle)
        return cycles

    # the model finds the entry on the read-back without the step
    model = Timing()
    entry = None
    for n, cycle in enumerate(readback(total)):
        model.step(lanes_of(cycle), cfg=cfg)
        if model.status()["phase_lock"]:
            entry = n
            break
    if entry is None:
        raise SystemExit("the read-back never reached TRACK")
    return readback(entry + 40)


def test_noise(rng, mode, offset):
    # wide-band noise walks the frequency register to the edge of the pull-in range, and the
    # read-back that follows starts its pull-in from there
    cycles = []
    cfg = default_cfg()
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
    lanes = 2 if mode == 0 else 1
    noise_cycles = 12000 if mode == 0 else 24000
    for n in range(noise_cycles + 8 * noise_cycles // 6):
        cycle = Cycle(mode, cfg)
        if n < noise_cycles:
            samples = [int(round(rng.gauss(0.0, 60.0))) for _ in range(lanes)]
            samples = [max(-SAMPLE_LIMIT - 1, min(SAMPLE_LIMIT, value)) for value in samples]
        else:
            samples = [wave.sample() for _ in range(lanes)]
        cycle.sample0 = samples[0]
        cycle.sample1 = samples[1] if lanes == 2 else 0
        cycles.append(cycle)
    return cycles


def grid_runs(cycles, mode, cfg, steps):
    # runs of four bits whose residuals of each direction alternate between +d and -d, one
    # window of W/4 runs for every d of steps; the remainder is set in every cycle, so no error
    # depends on the period
    lanes = 2 if mode == 0 else 1
    bit_cycles = 4 // lanes
    run_cycles = 4 * bit_cycles
    window_cycles = run_cycles << (cfg.fd_win_shift - 2)

    # f is 8 for the samples 150 and -10, so tau is 2^21 at 4x (pair 1) and 0 at 8x (pair 0)
    tau = ONE if mode == 0 else 0
    for _ in range(2):
        cycle = Cycle(mode, cfg)
        cycle.rst_n = 0
        cycle.remainder = 0
        cycles.append(cycle)
    upper = [0, 0]
    sign = 1
    for n in range(window_cycles * len(steps)):
        step = steps[n // window_cycles]
        low = tau - step if mode == 0 else -step
        cycle = Cycle(mode, cfg)
        position = n % run_cycles
        crossing = position == run_cycles - 1
        if crossing:
            direction = int(sign > 0)
            cycle.remainder = tau - (low + step * upper[direction])
            upper[direction] ^= 1
        elif position % bit_cycles == bit_cycles - 1:
            cycle.remainder = ONE // 2
        else:
            cycle.remainder = 3 * ONE
        high, near = 150 * sign, 10 * sign
        if mode == 0:
            cycle.sample0, cycle.sample1 = (high, -near) if crossing else (near, near)
        else:
            cycle.sample0 = -near if crossing else (high if position == run_cycles - 2 else near)
        if crossing:
            sign = -sign
        cycles.append(cycle)


def replay(cycles):
    """Runs the model over stimulus with the remainder set in every cycle. Gives the residuals
    taken in PULL_IN, the cycles outside PULL_IN and the closed windows, each as its cycle, its
    counts of used and off-grid residuals and its lock result."""
    model = Timing()
    residuals = []
    locked = set()
    windows = []
    for n, cycle in enumerate(cycles):
        if not cycle.rst_n:
            model = Timing()
            continue
        model.remainder = cycle.remainder
        model.carry = 0
        counts = (model.used, model.off_grid)
        model.step(lanes_of(cycle), cfg=cycle.cfg)
        if model.state != PULL_IN:
            locked.add(n)
        elif model.stage1 is not None and model.stage1.rho_ok:
            residuals.append((n, model.stage1.rho))
        if model.fd_close is not None:
            windows.append((n, *counts, model.fd_close[1]))
    return residuals, locked, windows


def test_grid_edge(rng, mode):
    # d is the off-grid threshold itself (every residual off the grid) or one LSB inside it
    # (none off)
    cycles = []
    checks = []
    for episode in range(24):
        inside = episode % 2
        grid_thr = rng.randint(1, 255 if mode == 0 else 127)
        cfg = default_cfg(fd_grid_thr=grid_thr, fd_win_shift=rng.randint(4, 6),
                          fd_lock_thr=rng.randint(1, 255), favg_shift=9)
        step = (grid_thr << 14) - inside
        first = len(cycles)
        grid_runs(cycles, mode, cfg, [step] * 7)
        checks.append((first, len(cycles), step, inside))

    # the model must take residuals on both edges in every episode while it pulls in, and
    # leave PULL_IN in every episode whose residuals lie inside the grid
    residuals, locked, _ = replay(cycles)
    for first, last, step, inside in checks:
        seen = [rho for n, rho in residuals if first <= n < last]
        if seen.count(step) < 4 or seen.count(-step) < 4:
            raise SystemExit(f"residuals of +-{step} not reached in cycles {first} to {last}")
        if inside and not locked.intersection(range(first, last)):
            raise SystemExit(f"no frequency lock on the grid in cycles {first} to {last}")
    return cycles


def test_unclean_window(rng, mode):
    # windows on the grid except the third, whose residuals all lie off it, and lock must still
    # come with the fifth window
    cycles = []
    episodes = []
    configs = []
    for _ in range(8):
        grid_thr = rng.randint(16, 48)
        cfg = default_cfg(fd_grid_thr=grid_thr, fd_win_shift=rng.randint(4, 6), fd_lock_thr=255,
                          favg_shift=9)
        inside, outside = (grid_thr << 14) - 1, grid_thr << 14
        first = len(cycles)
        grid_runs(cycles, mode, cfg, [inside, inside, outside] + [inside] * 4)
        episodes.append((first, len(cycles)))
        configs.append(cfg)

    _, _, windows = replay(cycles)
    for (first, last), cfg in zip(episodes, configs):
        closed = [(used, off, good) for n, used, off, good in windows if first <= n < last]
        if len(closed) < 5:
            raise SystemExit(f"{len(closed)} windows closed in cycles {first} to {last}")
        window = 1 << cfg.fd_win_shift
        cleans = [int(max(1, window >> 4) <= used <= (window >> 2) + (window >> 3)
                      and off <= used >> 1) for used, off, _ in closed[:5]]
        if cleans != [1, 1, 0, 1, 1]:
            raise SystemExit(f"clean flags {cleans} of the first windows in cycles {first} to "
                             f"{last}, expected the third alone unclean")
        goods = [good for _, _, good in closed[:5]]
        if goods != [False, False, False, False, True]:
            raise SystemExit(f"lock results {goods} in cycles {first} to {last}, expected lock "
                             f"with the fifth window")
    return cycles


def acc_of(offset):
    # integrator word of a bit rate 1 + offset times the nominal one
    return int(round(4 * ONE * (1.0 / (1.0 + offset) - 1.0))) << 12


def readback_cycle(wave, mode, cfg):
    cycle = Cycle(mode, cfg)
    cycle.sample0 = wave.sample()
    cycle.sample1 = wave.sample() if mode == 0 else 0
    return cycle


def closed_loop(cycles, head):
    """Runs the model over the cycles, with hf_i of each cycle from head, which sees the model's
    registers before the cycle and its hf_o after it, as the head frequency unit would."""
    model = Timing()
    for n, cycle in enumerate(cycles):
        cycle.hf = head.aid(n, model, cycle)
        model.step(lanes_of(cycle), hold_defect=cycle.hold_defect, hold_settle=cycle.hold_settle,
                   flush=cycle.flush, cfg=cycle.cfg, hf=cycle.hf)
        head.seen(n, model)
    return model


def require(model, **least):
    for name, count in least.items():
        if model.events[name] < count:
            raise SystemExit(f"the stimulus gave {model.events[name]} {name} events, "
                             f"expected at least {count}")


class FixedHead:
    """H, its window and the orders of each cycle from a table of spans."""

    def __init__(self, spans):
        self.spans = spans

    def aid(self, n, model, cycle):
        value = NO_AID
        for first, last, hf in self.spans:
            if first <= n < last:
                value = hf
        return value

    def seen(self, n, model):
        pass


def window(freq, half):
    return dict(freq=freq, low=max(freq - half, -ACC_LIMIT), high=min(freq + half, ACC_LIMIT - 1))


def test_settle(rng, mode, offset):
    # episodes after resets with a tight and a loose settle threshold and random blocks
    cycles = []
    lanes = 2 if mode == 0 else 1
    for episode in range(4):
        cfg = default_cfg(favg_shift=9, settle_en=1, settle_shift=rng.choice([0, 1, 3, 5, 6]),
                          settle_thr=rng.randint(1, 6) if episode % 2 == 0 else 255)
        for _ in range(3):
            cycle = Cycle(mode, cfg)
            cycle.rst_n = 0
            cycles.append(cycle)
        wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
        for n in range(12000 // lanes * 2 // 2):
            cycle = readback_cycle(wave, mode, cfg)
            if n == 3000:
                cycle.hold_defect = 1
            cycles.append(cycle)
    model = Timing()
    for cycle in cycles:
        if not cycle.rst_n:
            events = model.events
            model = Timing()
            model.events = events
            continue
        model.step(lanes_of(cycle), hold_defect=cycle.hold_defect, cfg=cycle.cfg)
    require(model, settle_wait=1, settled=2, unsettled=2)
    return cycles


def test_settle_entry(rng, mode, offset):
    # episodes after resets with the settle test on at the block and threshold of the
    # specification, which must let a locked loop into TRACK within 600 bits of its entry to
    # ACQUIRE
    cycles = []
    lanes = 2 if mode == 0 else 1
    per_bit = 4 // lanes
    cfg = default_cfg(favg_shift=9, settle_en=1, settle_shift=6, settle_thr=64)
    episodes = []
    for episode in range(4):
        for _ in range(3):
            cycle = Cycle(mode, cfg)
            cycle.rst_n = 0
            cycles.append(cycle)
        first = len(cycles)
        wave = Waveform(rng, offset if episode % 2 == 0 else -offset, amplitude=120.0, noise=4.0)
        for _ in range(2400 * per_bit):
            cycles.append(readback_cycle(wave, mode, cfg))
        episodes.append((first, len(cycles)))
    model = Timing()
    entries = {}
    for n, cycle in enumerate(cycles):
        if not cycle.rst_n:
            events = model.events
            model = Timing()
            model.events = events
            continue
        before = model.state
        model.step(lanes_of(cycle), cfg=cycle.cfg)
        if model.state != before:
            entries.setdefault((model.state, next(e for e in episodes if e[0] <= n < e[1])), n)
    for episode in episodes:
        acquire, track = entries.get((ACQUIRE, episode)), entries.get((TRACK, episode))
        if acquire is None or track is None or track - acquire > 600 * per_bit:
            raise SystemExit(f"the episode from cycle {episode[0]} entered ACQUIRE at {acquire} "
                             f"and TRACK at {track}, more than 600 bits later")
    require(model, settled=4)
    return cycles


def test_load(rng, mode, offset):
    # H near the bit rate from the start: a load in PULL_IN, then a step of the read-back of
    # 1.2 % outside the window of 0.4 %, which the clamp holds at its edge until the loop leaves
    # TRACK with a load, and a defect hold in TRACK after which nothing is loaded
    lanes = 2 if mode == 0 else 1
    total = 40000 // lanes
    cfg = default_cfg(favg_shift=9)
    truth = acc_of(offset)
    h = truth + rng.randint(-1, 1) * (acc_of(0.0005) if offset else 0)
    aided = HfAid(aid=1, valid=1, **window(h, 131 * WINDOW_UNIT))
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
    step_at = total // 2
    hold_at = total // 4
    cycles = []
    for n in range(total):
        if n == step_at:
            wave.retune(offset + (-0.012 if offset > 0 else 0.012))
        elif n == step_at + 12000 // lanes:
            wave.retune(offset)
        cycle = readback_cycle(wave, mode, cfg)
        cycle.hold_defect = int(hold_at <= n < hold_at + 200)
        cycles.append(cycle)
    model = closed_loop(cycles, FixedHead([(0, total, aided)]))
    require(model, load_pull_in=1, load_exit=1, limited=20, moved=1)
    return cycles


def test_edge(rng, mode, offset):
    # H on the bit rate with a window of 0.4 %, then a slow drift of the read-back by 0.6 % that
    # TRACK follows to the edge of the window, where the loop must leave TRACK
    lanes = 2 if mode == 0 else 1
    total = 48000 // lanes
    cfg = default_cfg(favg_shift=9)
    aided = HfAid(aid=1, valid=1, **window(acc_of(offset), 131 * WINDOW_UNIT))
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
    step_at = total // 3
    back_at = step_at + 24000 // lanes
    drift = -0.006 if offset > 0 else 0.006
    ramp = 12000 // lanes
    cycles = []
    for n in range(total):
        if step_at <= n < step_at + ramp and (n - step_at) % 100 == 0:
            wave.retune(offset + drift * (n - step_at + 100) / ramp)
        elif n == back_at:
            wave.retune(offset)
        cycles.append(readback_cycle(wave, mode, cfg))

    class Watch(FixedHead):
        track_beyond = 0

        def seen(self, n, model):
            if settled_at <= n < back_at and model.state == TRACK:
                self.track_beyond += 1

    # the drift ends 0.2 % beyond the window, where the loop must be out of TRACK
    settled_at = step_at + ramp + 8000 // lanes
    head = Watch([(0, total, aided)])
    model = closed_loop(cycles, head)
    require(model, edge_exit=1, load_exit=1)
    if head.track_beyond:
        raise SystemExit(f"TRACK for {head.track_beyond} cycles beyond the window")
    return cycles


def test_clamp(rng, mode, offset):
    # H 0.25 % off with a window of 0.1 %, so the integrator runs into the edge, then H walks
    # back in steps of 1/64 of the error as a confirmed H would, and the window opens at the end
    lanes = 2 if mode == 0 else 1
    total = 36000 // lanes
    cfg = default_cfg(favg_shift=9, settle_en=rng.randint(0, 1), settle_shift=4, settle_thr=64)
    truth = acc_of(offset)
    wrong = truth + (acc_of(-0.0025) if rng.randint(0, 1) else acc_of(0.0025))
    narrow = 33 * WINDOW_UNIT
    spans = []
    first = 0
    h = wrong
    for k in range(16):
        last = total // 3 + k * (total // 48)
        spans.append((first, last, HfAid(aid=1, valid=1, **window(h, narrow))))
        first = last
        h += (truth - h) // 4
    spans.append((first, total, HfAid(aid=1, valid=1, **window(truth, 131 * WINDOW_UNIT))))
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
    cycles = []
    for n in range(total):
        cycle = readback_cycle(wave, mode, cfg)
        cycle.hold_defect = int(total // 2 <= n < total // 2 + 150)
        cycles.append(cycle)
    model = closed_loop(cycles, FixedHead(spans))
    require(model, load_pull_in=1, limited=50, moved=5)
    edges = sum(1 for cycle in cycles if cycle.hf.valid)
    if edges == 0:
        raise SystemExit("no aided cycle")
    return cycles


class SharedHead:
    """A head frequency unit of one beam: shared pull-in, a provisional H from the beam's own
    locked window, then ordered returns, one of them during a hold."""

    def __init__(self, returns):
        self.shared = 0
        self.h = None
        self.returns = returns

    def aid(self, n, model, cycle):
        restart, drop = self.returns.get(n, (0, 0))
        if drop:
            self.h = None
            self.shared = 0
        if self.h is None:
            return HfAid(aid=1, valid=0, member=1, restart=restart, shared=self.shared)
        return HfAid(aid=1, valid=1, member=0, restart=restart,
                     **window(self.h, 131 * WINDOW_UNIT))

    def seen(self, n, model):
        out = model.hf_out
        if self.h is None and out.result:
            self.shared += out.step << 12
            if not -PULL_IN_LIMIT <= self.shared <= PULL_IN_LIMIT:
                self.shared = 0
            if out.result_good:
                self.h = self.shared


def test_member(rng, mode, offset):
    # shared pull-in of one member with holds, a provisional H and its load, a return in TRACK,
    # a return during a hold that waits for its end, and a drop back to shared pull-in
    lanes = 2 if mode == 0 else 1
    total = 40000 // lanes
    cfg = default_cfg(favg_shift=9, settle_en=1, settle_shift=5, settle_thr=16)
    wave = Waveform(rng, offset, amplitude=120.0, noise=4.0)
    quarter = total // 4
    hold_spans = [(200 // lanes, 260 // lanes), (2 * quarter, 2 * quarter + 300)]
    returns = {quarter: (1, 0), 2 * quarter + 100: (1, 0), 2 * quarter + 120: (1, 0),
               3 * quarter: (1, 1)}
    cycles = []
    for n in range(total):
        cycle = readback_cycle(wave, mode, cfg)
        cycle.hold_defect = int(any(a <= n < b for a, b in hold_spans))
        cycle.hold_settle = int(n == quarter + 3000 // lanes)
        cycles.append(cycle)
    model = closed_loop(cycles, SharedHead(returns))
    require(model, member=200, load_pull_in=2, pending=1, **{"return": 3})
    return cycles


def random_aid(rng, model, hf, held, truth):
    # orders and bounds that change now and then, on the rate of the read-back, near the
    # integrator or anywhere. They change less often on a read-back, because a loop that a
    # window holds at its edge fails every update and must have time to lock
    if rng.random() < (0.02 if truth is None else 0.002):
        pick = rng.random()
        half = rng.choice([0, 1 << 12, 33 * WINDOW_UNIT, 131 * WINDOW_UNIT, 1 << 28])
        if truth is not None and pick < 0.7:
            centre = truth
            half = max(half, 131 * WINDOW_UNIT)
        elif pick < 0.85:
            centre = model.acc
        else:
            centre = rng.randrange(-ACC_LIMIT, ACC_LIMIT)
        shared = (model.acc + rng.randint(-(1 << 22), 1 << 22) if rng.random() < 0.8
                  else rng.randrange(-ACC_LIMIT, ACC_LIMIT))
        hf = HfAid(aid=int(rng.random() < 0.8), valid=int(rng.random() < 0.5),
                   member=int(rng.random() < 0.5), restart=0,
                   shared=max(-ACC_LIMIT, min(ACC_LIMIT - 1, shared)), **window(centre, half))
        if rng.random() < 0.05:
            hf = replace(hf, low=hf.high, high=hf.low)
    return replace(hf, restart=int(rng.random() < (0.01 if held else 0.0015)))


# model run

def lanes_of(cycle):
    return Lanes(valid=cycle.valid, defect=cycle.defect, mode=cycle.mode,
                 sample0=cycle.sample0, sample1=cycle.sample1 if cycle.mode == 0 else 0)


def status_fields(model):
    status = model.status()
    return [model.corr, status["freq"], status["freq_avg"], status["freq_lock"],
            status["phase_lock"], status["coasting"]]


def expected_line(n, outputs, lock_count, hf_fields):
    # the lock counter is no port, it only lets the testbench judge its stimulus
    return "e " + " ".join(str(v) for v in [n] + outputs + [lock_count] + hf_fields) + "\n"


def run(cycles, stim_path, exp_path):
    model = Timing()
    with open(stim_path, "w") as stim, open(exp_path, "w") as exp:
        for n, cycle in enumerate(cycles):
            if not cycle.rst_n:
                model = Timing()
                lock_count = model.lock_count
                remainder = cycle.remainder if cycle.remainder is not None else 0
                outputs = status_fields(model) + [0, 0]
                hf_out = model.beam_out(cycle.hold_defect or cycle.hold_settle,
                                        cycle.flush or not cycle.cfg.timing_en)
            else:
                if cycle.remainder is not None:
                    model.remainder = cycle.remainder
                    model.carry = 0
                remainder = model.remainder
                before = status_fields(model)
                lock_count = model.lock_count
                _, error, _, _, _ = model.step(lanes_of(cycle), hold_defect=cycle.hold_defect,
                                               hold_settle=cycle.hold_settle, flush=cycle.flush,
                                               cfg=cycle.cfg, hf=cycle.hf)
                outputs = before + ([1, error] if error is not None else [0, 0])
                hf_out = model.hf_out
            lane_count = (2 if cycle.mode == 0 else 1) if cycle.valid else 0
            strobe = int(bool(cycle.valid) and remainder < lane_count * ONE)
            base = (remainder >> 21) & 1 if cycle.mode == 0 else 0
            mu = (remainder >> 13) & 255
            cfg = [getattr(cycle.cfg, name) for name in CFG_FIELDS]
            fields = [n, cycle.rst_n, cycle.flush, cycle.valid, cycle.mode, cycle.sample0,
                      cycle.sample1, cycle.defect, cycle.hold_defect, cycle.hold_settle,
                      remainder, strobe, base, mu] + cfg
            fields += [getattr(cycle.hf, name) for name in HF_FIELDS]
            stim.write("c " + " ".join(str(v) for v in fields) + "\n")
            hf_fields = [getattr(hf_out, name) for name in HF_OUT_FIELDS]
            exp.write(expected_line(n, outputs, lock_count, hf_fields))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("stim")
    parser.add_argument("exp")
    parser.add_argument("--mode", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=float, default=0.0)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.test == "first_word":
        cycles = test_first_word(rng, args.mode, "reset")
    elif args.test == "first_word_flush":
        cycles = test_first_word(rng, args.mode, "flush")
    elif args.test == "random":
        cycles = test_random(rng, args.mode)
    elif args.test == "reset_span":
        cycles = test_reset_span(rng, args.mode)
    elif args.test == "track":
        cycles = test_track(rng, args.mode, args.offset)
    elif args.test == "track_level":
        cycles = test_track(rng, args.mode, args.offset, level=30.0)
    elif args.test == "glitch":
        cycles = test_glitch(rng, args.mode, args.offset)
    elif args.test == "track_exit":
        cycles = test_track_exit(rng, args.mode, args.offset)
    elif args.test == "track_entry":
        cycles = test_track_entry(rng, args.mode, args.offset)
    elif args.test == "noise":
        cycles = test_noise(rng, args.mode, args.offset)
    elif args.test == "grid_edge":
        cycles = test_grid_edge(rng, args.mode)
    elif args.test == "unclean_window":
        cycles = test_unclean_window(rng, args.mode)
    elif args.test == "settle":
        cycles = test_settle(rng, args.mode, args.offset)
    elif args.test == "settle_entry":
        cycles = test_settle_entry(rng, args.mode, args.offset)
    elif args.test == "load":
        cycles = test_load(rng, args.mode, args.offset)
    elif args.test == "edge":
        cycles = test_edge(rng, args.mode, args.offset)
    elif args.test == "clamp":
        cycles = test_clamp(rng, args.mode, args.offset)
    elif args.test == "member":
        cycles = test_member(rng, args.mode, args.offset)
    elif args.test == "random_aid":
        cycles = test_random(rng, args.mode, aid_rng=random.Random(args.seed + 1000))
    else:
        raise SystemExit(f"unknown test {args.test}")
    # the reset that starts every test sees the settings of the first cycle
    for _ in range(2):
        cycle = Cycle(args.mode, cycles[0].cfg)
        cycle.rst_n = 0
        cycle.remainder = 0
        cycles.insert(0, cycle)

    run(cycles, args.stim, args.exp)


if __name__ == "__main__":
    main()
