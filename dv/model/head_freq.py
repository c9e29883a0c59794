#!/usr/bin/env python3
import argparse
import bisect
import json
import math
from dataclasses import asdict, dataclass, field, replace
from multiprocessing import Pool
from pathlib import Path

import numpy as np

import channel
import float_rx
import lock_study
import xtalk
from float_rx import ACQUIRE, PULL_IN, TRACK

# NCO LSB in samples, and the units of the window and of the pull-in range
FREQ_LSB = 2.0 ** -21
WINDOW_UNIT = 256 * FREQ_LSB
PULL_IN_RANGE = 2 ** 18 * FREQ_LSB
SHARE = {1: 1.0, 2: 0.5, 3: 21 / 64, 4: 0.25}
MARK_PHASE = 0.35
FRAMER_WINDOW = 4
LOSS_LIMIT = 4


@dataclass
class HeadSettings:
    aid_en: bool = False
    step_shift: int = 12
    confirm_frames: int = 2
    window: int = 131
    aided_limit: int = 16
    shot_blocks: tuple = ()
    shot_results: int = 16
    phasor_fixed: bool = False
    shot_clamp: bool = False
    shot_windows: tuple = ()


@dataclass
class BeamPort:
    """What a beam's timing loop and the head frequency unit exchange in every cycle."""
    state: int = PULL_IN
    freq: float = 0.0
    held: bool = False
    times: list = field(default_factory=list)
    results: list = field(default_factory=list)
    at_edge: bool = False
    member: bool = False
    aided: bool = False
    shared: float = 0.0
    head: float = 0.0
    low: float = 0.0
    high: float = 0.0
    returned: bool = False
    block_shift: int = 0
    window_shift: int = 0
    shot: int = 0


class MarkFramer:
    """Sync marks of one beam, taken from the channel's mark positions and the strobes placed
    on the bit grid of the track. A mark is found when exactly one strobe falls on each of its
    bits, each within MARK_PHASE of a bit of the locked strobe phase. The framer keeps a grid
    of frame_len strobes with a window of FRAMER_WINDOW either side, as the framer does."""

    def __init__(self, case, phase):
        self.decimation = case.params.osr // 4
        self.grid = np.asarray(case.bit_time(np.arange(case.bits.size + 1)), dtype=float)
        self.syncs = [int(s) for s in case.syncs]
        self.length = len(case.params.sync_pattern)
        self.frame = case.params.frame_len
        self.phase = phase
        self.spans = [(item["start"] - 16, item["start"] + item["length"] + 16)
                      for item in case.defects]
        self.next = 0
        self.searching = False
        self.synced = False
        self.expected = 0
        self.misses = 0
        self.count = 0
        self.first_sync = None
        self.history = []

    def due(self, times):
        if self.next >= len(self.syncs) or not times:
            return False
        end = self.syncs[self.next] + self.length + 1
        return end < self.grid.size and times[-1] * self.decimation > self.grid[end]

    def find(self, times):
        start = self.syncs[self.next]
        low = bisect.bisect_left(times, self.grid[max(start - 2, 0)] / self.decimation)
        strobes = np.asarray(times[low:]) * self.decimation
        position = np.interp(strobes, self.grid, np.arange(self.grid.size)) - self.phase
        bit = np.round(position).astype(int)
        inside = np.flatnonzero((bit >= start) & (bit < start + self.length))
        if inside.size != self.length or np.any(np.diff(bit[inside]) != 1):
            return None
        if np.max(np.abs(position[inside] - bit[inside])) > MARK_PHASE:
            return None
        return low + int(inside[0])

    def excused(self, mark):
        low, high = mark - FRAMER_WINDOW, mark + self.length + FRAMER_WINDOW
        return any(start < high and low < end for start, end in self.spans)

    def update(self, times, tracking):
        """Decides every mark that the strobes have passed; returns the events of the call."""
        events = []
        while self.due(times):
            mark = self.syncs[self.next]
            strobe = self.find(times)
            if not self.searching:
                pass
            elif not self.synced:
                if strobe is not None:
                    self.synced = True
                    self.expected = strobe + self.frame
                    self.misses = self.count = 0
                    events.append("sync")
                    if self.first_sync is None:
                        self.first_sync = mark + self.length
            else:
                offset = None if strobe is None else strobe - self.expected
                if offset == 0:
                    self.misses = 0
                    self.count = self.count + 1 if tracking else 0
                    self.expected = strobe + self.frame
                    events.append("mark")
                elif offset is not None and abs(offset) <= FRAMER_WINDOW:
                    self.misses = self.count = 0
                    self.expected = strobe + self.frame
                    events.append("slip")
                elif self.excused(mark):
                    self.expected += self.frame
                    events.append("excused")
                else:
                    self.count = 0
                    self.misses += 1
                    self.expected += self.frame
                    events.append("miss")
                    if self.misses >= LOSS_LIMIT:
                        self.synced = False
                        events.append("loss")
            self.history.append((mark, events[-1] if events else "idle"))
            self.next += 1
        return events


class HeadFrequency:
    """Head frequency unit of nrc_rdc4 over the ports of its beams, stepped once per cycle
    between the beams' words."""

    def __init__(self, settings, ports, framers, frame_len):
        self.settings = settings
        self.ports = ports
        self.framers = framers
        self.frame_len = frame_len
        self.width = settings.window * WINDOW_UNIT
        beams = len(ports)
        self.valid = False
        self.confirmed = False
        self.head = 0.0
        self.shared = 0.0
        self.members = 0
        self.gathered = 0
        self.shot = 0
        self.products = 0j
        self.pointer = 0
        self.alone = [False] * beams
        self.is_confirmed = [False] * beams
        self.aided_strobes = [0] * beams
        self.strobes_seen = [0] * beams
        self.cycle = 0
        self.events = []

    def note(self, kind, beam=None, value=None):
        self.events.append(dict(cycle=self.cycle, kind=kind, beam=beam, value=value))

    def drop(self, reason):
        self.note("drop", value=reason)
        self.valid = self.confirmed = False
        self.shared = 0.0
        self.restart_shots()
        for beam, port in enumerate(self.ports):
            if not self.is_confirmed[beam] or port.at_edge:
                port.returned = True
            self.alone[beam] = False
            self.aided_strobes[beam] = 0

    def step(self):
        settings = self.settings
        ports = self.ports
        self.cycle += 1

        # shared pull-in from the window results of the last cycle
        results = [item for port in ports for item in port.results]
        for port in ports:
            port.results = []
        if results and not self.valid and settings.shot_blocks:
            # S stays put for a shot, so the phasor products of every member and window add
            # up coherently, and one angle at the end of the shot moves S
            for _, _, products, scale in results:
                self.products += products
                self.gathered += 1
            # a shot takes shot_results windows of each member, whatever the number of members
            if self.gathered >= max(settings.shot_results, 1) * max(self.members, 1):
                turn = math.atan2(self.products.imag, self.products.real) / (2.0 * math.pi)
                if settings.phasor_fixed:
                    turn = min(round(turn * 2 ** 16), 2 ** 15 - 1) / 2 ** 16
                total = self.shared + turn * scale
                if settings.shot_clamp:
                    self.shared = min(max(total, -PULL_IN_RANGE), PULL_IN_RANGE)
                else:
                    self.shared = total if abs(total) <= PULL_IN_RANGE else 0.0
                self.note("shot", value=self.shared)
                self.shot += 1
                self.gathered = 0
                self.products = 0j
                if self.shot == len(settings.shot_blocks):
                    self.valid = True
                    self.head = self.shared
                    self.note("provisional", value=self.head)
        elif results and not self.valid:
            total = self.shared + sum(item[0] for item in results) * SHARE[self.members]
            self.shared = total if abs(total) <= PULL_IN_RANGE else 0.0
            if any(item[1] for item in results):
                self.valid = True
                self.head = self.shared
                self.note("provisional", value=self.head)

        # confirmation from the framers
        was_confirmed = list(self.is_confirmed)
        for beam, (port, framer) in enumerate(zip(ports, self.framers)):
            tracking = port.state == TRACK
            if tracking and not framer.searching:
                framer.searching = True
            framer.update(port.times, tracking)
            if not tracking:
                framer.count = 0
            self.is_confirmed[beam] = (tracking and framer.synced
                                       and framer.count >= max(settings.confirm_frames, 1))
        if settings.aid_en:
            self.confirm(was_confirmed)

        # H follows the confirmed beams in turn
        if self.confirmed and any(self.is_confirmed):
            beams = len(ports)
            for _ in range(beams):
                self.pointer = (self.pointer + 1) % beams
                if self.is_confirmed[self.pointer]:
                    break
            self.head += (ports[self.pointer].freq - self.head) * 2.0 ** -settings.step_shift

        # what the beams take in the next cycle
        self.members = 0
        for beam, port in enumerate(ports):
            port.aided = settings.aid_en and self.valid and not self.alone[beam]
            port.member = (settings.aid_en and not self.valid and not self.alone[beam]
                           and port.state == PULL_IN and not port.held)
            self.members += port.member
            port.head = self.head
            port.low, port.high = self.head - self.width, self.head + self.width
        if self.members == 0 and not self.valid:
            self.shared = 0.0
            self.restart_shots()
        blocks = settings.shot_blocks
        for port in ports:
            port.shared = self.shared
            port.block_shift = blocks[min(self.shot, len(blocks) - 1)] if blocks else 0
            windows = settings.shot_windows
            port.window_shift = windows[min(self.shot, len(windows) - 1)] if windows else 0
            port.shot = self.shot

    def restart_shots(self):
        self.gathered = self.shot = 0
        self.products = 0j

    def confirm(self, was_confirmed):
        settings = self.settings
        ports = self.ports
        gained = [b for b, now in enumerate(self.is_confirmed) if now and not was_confirmed[b]]
        lost = [b for b, now in enumerate(self.is_confirmed) if was_confirmed[b] and not now]
        for beam in gained:
            self.alone[beam] = False
            self.aided_strobes[beam] = 0
            self.note("confirmed", beam)
        if any(self.is_confirmed) and not self.confirmed:
            if not self.valid:
                self.head = ports[self.is_confirmed.index(True)].freq
            self.valid = self.confirmed = True
            self.note("head confirmed", value=self.head)
        if self.confirmed and lost and not any(self.is_confirmed):
            self.drop("no confirmed beam")
            return
        if self.confirmed and any(ports[beam].at_edge for beam in lost):
            self.drop("lost at the edge")
            return

        # frames aided without confirmation
        for beam, port in enumerate(ports):
            strobes = len(port.times)
            fresh = strobes - self.strobes_seen[beam]
            self.strobes_seen[beam] = strobes
            if not (port.aided and port.state != PULL_IN) or self.is_confirmed[beam]:
                if self.is_confirmed[beam] or port.state == PULL_IN:
                    self.aided_strobes[beam] = 0
                continue
            self.aided_strobes[beam] += fresh
            limit = settings.aided_limit
            if limit and self.aided_strobes[beam] >= limit * self.frame_len:
                if not self.confirmed:
                    self.drop(f"beam {beam} unconfirmed for {limit} frames")
                    return
                self.alone[beam] = True
                self.aided_strobes[beam] = 0
                port.returned = True
                self.note("alone", beam)


def locked_phase(params, receiver, coef):
    """Fractional bit position of the strobes of a locked loop on a clean track, the same
    for every beam of the head because they load one bank."""
    clean = replace(params, bits=6000, snr_db=None, freq_offset=0.0, tracks=None,
                    track_rates=None, xtalk_db=None, xtalk_skew=None, phase_jumps=[],
                    rate_steps=[], defects=[], random_dropouts=None)
    case = channel.synthesize(clean)
    z, hold = float_rx.front(case, receiver, coef)
    lanes = 2 if params.osr == 4 else 1
    _, times, _, _, _, _ = float_rx.recover_timing(z, receiver, hold[:z.size], 0.0, lanes)
    grid = case.bit_time(np.arange(case.bits.size))
    position = np.interp(times[times.size // 2:] * (params.osr // 4), grid,
                         np.arange(case.bits.size))
    angle = np.angle(np.mean(np.exp(2j * math.pi * position)))
    return angle / (2 * math.pi)


def run_head(cases, receiver, settings, coef=None, phase=None):
    """Runs the timing loops of every beam of a head in step with the head frequency unit.
    Returns the unit and, per beam, its loop result, port and framer."""
    params = cases[0].params
    osr = params.osr
    lanes = 2 if osr == 4 else 1
    if coef is None:
        coef = float_rx.design_preeq(params, receiver)
    if phase is None:
        phase = locked_phase(params, receiver, coef)
    fronts = [float_rx.front(case, receiver, coef) for case in cases]
    size = min(z.size for z, _ in fronts)
    ports = [BeamPort() for _ in cases]
    loops = [float_rx.timing_loop(z[:size], receiver, hold[:size], 0.0, lanes, None, port)
             for (z, hold), port in zip(fronts, ports)]
    framers = [MarkFramer(case, phase) for case in cases]
    unit = HeadFrequency(settings, ports, framers, params.frame_len)
    trace = [dict(pull_in=None, track=None, track_freq=None) for _ in cases]
    results = [None] * len(cases)
    last = [PULL_IN] * len(cases)
    for loop in loops:
        next(loop)
    word = 1
    while any(result is None for result in results):
        unit.step()
        for beam, loop in enumerate(loops):
            if results[beam] is not None:
                continue
            try:
                next(loop)
            except StopIteration as done:
                results[beam] = done.value
            state = ports[beam].state
            if last[beam] == PULL_IN and state != PULL_IN and trace[beam]["pull_in"] is None:
                trace[beam]["pull_in"] = (word, ports[beam].freq)
            if state == TRACK and trace[beam]["track"] is None:
                trace[beam]["track"] = (word, ports[beam].freq)
            last[beam] = state
        word += 1
    return dict(unit=unit, results=results, ports=ports, framers=framers, trace=trace,
                lanes=lanes, phase=phase)


# study

AIDED = dict(asdict(HeadSettings(aid_en=True)))
VARIANTS = {
    "single": dict(head={}, timing=dict(settle_en=False)),
    "aided": dict(head=AIDED, timing=dict(settle_en=True)),
    "same": dict(head=AIDED, timing=dict(settle_en=True, fd_same_direction=True)),
    "same+drop": dict(head=AIDED, timing=dict(settle_en=True, fd_same_direction=True,
                                              fd_short_drop=True)),
}


def phasor(blocks, results, win_shift, fixed=False, clamp=False):
    """Phasor pull-in in shots with the HF_PULL fields: the block shift of every shot,
    the member window results per shot and the member window of 2^win_shift strobes, or a
    list of window shifts, one per shot, which the unit does not offer. fixed takes the RTL's phasor table and nominal period, clamp limits a shot's move to
    the pull-in range instead of restarting S from zero."""
    windows = list(win_shift) if isinstance(win_shift, (list, tuple)) else []
    return dict(head=dict(AIDED, shot_blocks=list(blocks), shot_results=results,
                          phasor_fixed=fixed, shot_clamp=clamp, shot_windows=windows),
                timing=dict(fd_block_shift=blocks[0],
                            fd_win_shift=windows[0] if windows else win_shift,
                            fd_phasor_fixed=fixed))


VARIANTS["phasor"] = phasor([3, 4, 4], 16, 8)
# HF_PULL at reset, with the move limited to the pull-in range as in the unit
PULL_RESET = dict(blocks=list(xtalk.PULL.blocks[:xtalk.PULL.shots]),
                  results=xtalk.PULL.shot_results, win_shift=xtalk.PULL.win_shift, clamp=True)


def named_variant(name):
    """A named variant, or phasor-B-R-W[-fixed][-clamp] with B the block shifts of the shots
    in a row of digits (phasor-345-4-8 is shots of 3, 4 and 5, 4 results, windows of 256).
    W may give one window shift per shot, separated by dots (phasor-356-1-6.7.7)."""
    if name in VARIANTS:
        return VARIANTS[name]
    fields = name.split("-")
    options = fields[4:]
    if (fields[0] != "phasor" or len(fields) < 4
            or any(options.count(option) > 1 for option in options)
            or not set(options) <= {"fixed", "clamp"}):
        raise ValueError(f"unknown variant {name}")
    blocks = [int(digit) for digit in fields[1]]
    if not 1 <= len(blocks) <= 3:
        raise ValueError(f"{name}: one to three shots")
    windows = [int(item) for item in fields[3].split(".")]
    return phasor(blocks, int(fields[2]), windows if len(windows) > 1 else windows[0],
                  "fixed" in options, "clamp" in options)


def study_params(base, seed, snr, osr, bits, offset=0.02):
    """Head of four tracks with each neighbour at -16 dB, skews within 8 bits, track rates
    within 0.1 % of a common offset of +2 % (odd seeds) or -2 % (even seeds)."""
    rng = np.random.default_rng(1000 + seed)
    rates = rng.uniform(-0.001, 0.001, xtalk.BEAMS + 2).round(5).tolist()
    skews = rng.uniform(-8.0, 8.0, (xtalk.BEAMS, 2)).round(2).tolist()
    return replace(base, bits=bits, seed=seed, snr_db=snr, osr=osr,
                   freq_offset=offset if seed % 2 else -offset, tracks=xtalk.BEAMS,
                   track_rates=rates, xtalk_db=-16.0, xtalk_skew=skews,
                   xtalk_width=xtalk.XTALK_WIDTH, xtalk_sign=xtalk.XTALK_SIGN)


def rate_error(case, freq):
    """Frequency error of the loop against the track, as a fraction of the bit rate."""
    true = case.samples_per_bit / (case.params.osr // 4)
    return true / (4.0 + freq) - 1.0


def bit_of(case, time):
    grid = case.bit_time(np.arange(case.bits.size))
    return int(np.interp(time, grid, np.arange(case.bits.size)))


def summarize(cases, run):
    unit = run["unit"]
    lanes = run["lanes"]
    decimation = cases[0].params.osr // 4
    beams = []
    for beam, case in enumerate(cases):
        strobes, times, _, lock, exits, entries = run["results"][beam]
        trace = run["trace"][beam]
        pull_word, pull_freq = trace["pull_in"] or (None, None)
        first = entries[0] if entries else times.size
        slips, where = lock_study.slips(case, times, decimation, first)
        framer = run["framers"][beam]
        confirmed = [e["cycle"] for e in unit.events if e["kind"] == "confirmed" and e["beam"] == beam]
        beams.append(dict(
            pull_in_bit=None if pull_word is None else bit_of(case, pull_word * lanes * decimation),
            pull_in_error=None if pull_freq is None else rate_error(case, pull_freq),
            track_bit=bit_of(case, times[entries[0]] * decimation) if entries else None,
            track_error=None if trace["track"] is None else rate_error(case, trace["track"][1]),
            first_sync=framer.first_sync, slips=slips,
            slip_bits=where, exits=len(exits), entries=len(entries),
            confirmed_bit=(bit_of(case, confirmed[0] * lanes * decimation) if confirmed
                           else None),
            misses=sum(1 for _, kind in framer.history if kind in ("miss", "slip"))))
    provisional = [e for e in unit.events if e["kind"] == "provisional"]
    shots = [e for e in unit.events if e["kind"] == "shot"]
    head = dict(events=[e for e in unit.events if e["kind"] in ("provisional", "head confirmed",
                                                                "drop", "alone")][:20])
    # the worst beam's rate error after each shot of the first pull-in
    head["shots"] = [(bit_of(cases[0], e["cycle"] * lanes * decimation),
                      max((rate_error(case, e["value"]) for case in cases), key=abs))
                     for e in shots[:len(unit.settings.shot_blocks)]]
    if provisional:
        value = provisional[0]["value"]
        head["provisional_bit"] = bit_of(cases[0], provisional[0]["cycle"] * lanes * decimation)
        head["provisional_error"] = [rate_error(case, value) for case in cases]
        width = unit.settings.window * WINDOW_UNIT
        head["provisional_within"] = all(
            abs(case.samples_per_bit / (case.params.osr // 4) - 4.0 - value) <= width
            for case in cases)
    return dict(beams=beams, head=head)


def run_point(point):
    base = channel.load_params(point["case"])
    if point.get("frame_len"):
        base = replace(base, frame_len=point["frame_len"])
    params = study_params(base, point["seed"], point["snr"], point["osr"], point["bits"],
                          point.get("offset", 0.02))
    cases = channel.synthesize_tracks(params)
    receiver = xtalk.receiver_params(point["timing"])
    coef = float_rx.design_preeq(cases[0].params, receiver)
    phase = locked_phase(cases[0].params, receiver, coef)
    out = dict(point)
    for name, head in point["variants"].items():
        settings = HeadSettings(**head["head"])
        variant = xtalk.receiver_params(dict(point["timing"], **head["timing"]))
        run = run_head(cases, variant, settings, coef, phase)
        out[name] = summarize(cases, run)
    return out


def percent(value):
    return "-" if value is None else f"{100 * value:+.3f}"


def report(r, names):
    lines = []
    for name in names:
        beams = r[name]["beams"]
        line = f"{r['osr']}x {r['snr']:4.1f} dB seed {r['seed']:2d} {name:10s}"
        provisional = r[name]["head"].get("provisional_error")
        if provisional is not None:
            line += (f" H at {r[name]['head']['provisional_bit']}: "
                     + " ".join(percent(e) for e in provisional))
        drops = [e["value"] for e in r[name]["head"]["events"] if e["kind"] == "drop"]
        if drops:
            line += f"  drops {len(drops)}"
        lines.append(line)
        for beam, b in enumerate(beams):
            lines.append(f"    beam {beam}: pull-in {b['pull_in_bit']} {percent(b['pull_in_error'])} %  "
                         f"TRACK {b['track_bit']} {percent(b['track_error'])} %  "
                         f"sync {b['first_sync']}  confirmed {b['confirmed_bit']}  "
                         f"slips {b['slips']}  exits {b['exits']}")
    return "\n".join(lines)


def spread(values, scale=1.0, digits=0):
    """Median and maximum of the values that exist, as text."""
    found = sorted(v * scale for v in values if v is not None)
    if not found:
        return "-, -"
    return f"{np.median(found):,.{digits}f}, {found[-1]:,.{digits}f}"


def summary(results, names, deadline=3000):
    """One line per setting and variant: the bit at which H became provisional, H off the
    worst beam's rate, and the beams in TRACK, with the first sync by the deadline, without a
    slip and confirmed."""
    lines = []
    keys = sorted({(r["osr"], r["snr"]) for r in results})
    for osr, snr in keys:
        points = [r for r in results if (r["osr"], r["snr"]) == (osr, snr)]
        for name in names:
            heads = [r[name]["head"] for r in points]
            beams = [b for r in points for b in r[name]["beams"]]
            worst = [max(abs(e) for e in h["provisional_error"]) if "provisional_error" in h
                     else None for h in heads]
            within = sum(bool(h.get("provisional_within")) for h in heads)
            tracked = [b for b in beams if b["track_bit"] is not None]
            entries = [b["track_bit"] for b in tracked]
            synced = [b for b in beams if b["first_sync"] is not None
                      and b["first_sync"] <= deadline]
            lines.append(
                f"{osr}x {snr:4.1f} dB {name:18s} seeds {len(points):2d}"
                f" | H bit {spread([h.get('provisional_bit') for h in heads])}"
                f" | H off {spread(worst, 100, 2)} %, within {within} of {len(points)}"
                f" | TRACK bit {spread(entries)}, {len(tracked)} of {len(beams)}"
                f" | sync by {deadline:,} {len(synced)} of {len(beams)}"
                f" | sync bit {spread([b['first_sync'] for b in beams])}"
                f" | no slip {sum(1 for b in tracked if b['slips'] == 0)}"
                f" | confirmed {sum(1 for b in beams if b['confirmed_bit'] is not None)}")
            shots = max((len(h.get("shots", [])) for h in heads), default=0)
            for shot in range(shots):
                errors = [abs(h["shots"][shot][1]) for h in heads if len(h["shots"]) > shot]
                lines.append(f"    after shot {shot}: worst beam off {spread(errors, 100, 2)} %")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="head frequency of the floating-point "
                                                 "receiver on a four-beam crosstalk head")
    parser.add_argument("case", help="single-track channel parameter file (JSON)")
    parser.add_argument("--snr", type=float, nargs="+", default=[15.0, 26.0])
    parser.add_argument("--osr", type=int, nargs="+", default=[4, 8])
    parser.add_argument("--seeds", type=int, nargs="+", default=list(range(1, 11)))
    parser.add_argument("--bits", type=int, default=20000)
    parser.add_argument("--timing", default="{}",
                        help="JSON object of timing fields in register units over LOCK_SETTINGS")
    parser.add_argument("--variants", default=json.dumps(VARIANTS),
                        help="JSON object of named runs, each with head and timing fields")
    parser.add_argument("--names", nargs="+",
                        help="named variants instead of --variants (see named_variant)")
    parser.add_argument("--frame-len", type=int, help="frame length in bits over the case's")
    parser.add_argument("--offset", type=float, default=2.0,
                        help="common bit-rate offset in percent, + on odd seeds, - on even")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", help="result file (JSON)")
    parser.add_argument("--summary", metavar="RESULT",
                        help="print the summary of a result file and run nothing")
    args = parser.parse_args()
    if args.summary:
        results = json.loads(Path(args.summary).read_text())
        names = [key for key in results[0] if isinstance(results[0][key], dict)
                 and "beams" in results[0][key]]
        print(summary(results, names))
        return
    timing = dict(xtalk.LOCK_SETTINGS, fd_win_shift=6, **json.loads(args.timing))
    if args.names:
        variants = {name: named_variant(name) for name in args.names}
    else:
        variants = json.loads(args.variants)
    points = [dict(case=args.case, seed=seed, snr=snr, osr=osr, bits=args.bits, timing=timing,
                   variants=variants, frame_len=args.frame_len, offset=args.offset / 100)
              for osr in args.osr for snr in args.snr for seed in args.seeds]
    print("timing " + json.dumps(timing))
    for name, variant in variants.items():
        print(f"{name}: " + json.dumps(variant))
    results = []
    with Pool(min(args.jobs, 3)) as pool:
        for r in pool.imap(run_point, points):
            results.append(r)
            print(report(r, variants), flush=True)
    print(summary(results, list(variants)))
    if args.out:
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump(results, handle, indent=1, default=float)


if __name__ == "__main__":
    main()
