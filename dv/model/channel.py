#!/usr/bin/env python3
import argparse
import json
import math
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np
from scipy import integrate, optimize, special

SAMPLES_PER_CYCLE = 2
DEFAULT_SYNC = "11110000000000001111111111110000"
PRBS_SEED = 0x7E
TRACK_SEED_STEP = 101


@dataclass
class ChannelParams:
    bits: int = 20000
    seed: int = 1
    osr: int = 4
    min_run: int = 3
    max_run: int = 9
    run_distribution: str = "maxentropic"
    frame_len: int = 1024
    sync_pattern: str = DEFAULT_SYNC
    first_sync: int | None = None
    response: str = "gaussian"
    pw50_bits: float = 2.5
    cutoff_per_bit: float = 0.3
    amplitude: float = 48.0
    offset: float = 0.0
    snr_db: float | None = 30.0
    jitter_rms: float = 0.0
    freq_offset: float = 0.0
    phase: float | None = None
    defects: list = field(default_factory=list)
    random_dropouts: dict | None = None
    damaged_syncs: list = field(default_factory=list)
    test_pattern: bool = False
    pattern_flips: list = field(default_factory=list)
    tracks: int | None = None
    track_rates: list | None = None
    xtalk_db: float | None = None
    xtalk_skew: list | None = None
    xtalk_width: float = 1.0
    xtalk_sign: float = 1.0
    phase_jumps: list = field(default_factory=list)
    rate_steps: list = field(default_factory=list)

    @classmethod
    def from_dict(cls, values):
        known = {name for name in cls.__dataclass_fields__}
        unknown = set(values) - known
        if unknown:
            raise ValueError(f"unknown channel parameters: {sorted(unknown)}")
        return cls(**values)


@dataclass
class ChannelCase:
    params: ChannelParams
    bits: np.ndarray
    syncs: np.ndarray
    samples: np.ndarray
    clean: np.ndarray
    noise_sigma: float
    samples_per_bit: float
    bit0_time: float
    defects: list
    track: int | None = None
    crosstalk: dict = field(default_factory=dict)
    skews: dict = field(default_factory=dict)
    times: np.ndarray | None = None
    events: list = field(default_factory=list)

    def bit_time(self, index):
        if self.times is None:
            return self.bit0_time + np.asarray(index) * self.samples_per_bit
        return time_of_bit(self.times, index)

    def bit_cycle(self, index):
        return np.floor(self.bit_time(index) / SAMPLES_PER_CYCLE).astype(np.int64)


def run_lengths(bits):
    bits = np.asarray(bits)
    edges = np.flatnonzero(np.diff(bits)) + 1
    bounds = np.concatenate(([0], edges, [bits.size]))
    return np.diff(bounds)


def runs_of(pattern):
    return run_lengths(np.array([int(c) for c in pattern], dtype=np.int8))


# run-length distribution

def maxentropic_runs(min_run, max_run):
    lengths = np.arange(min_run, max_run + 1)
    root = optimize.brentq(lambda r: np.sum(r ** lengths) - 1.0, 1e-9, 1.0)
    probability = root ** lengths
    return lengths, probability / probability.sum()


def run_distribution(params):
    if params.run_distribution == "maxentropic":
        return maxentropic_runs(params.min_run, params.max_run)
    if params.run_distribution == "uniform":
        lengths = np.arange(params.min_run, params.max_run + 1)
        return lengths, np.full(lengths.size, 1.0 / lengths.size)
    raise ValueError(f"unknown run distribution {params.run_distribution}")


def fill_runs(rng, total, count_parity, lengths, probability):
    """Draws run lengths that sum to total with a run count of the given parity."""
    min_run, max_run = lengths[0], lengths[-1]
    runs = []
    remaining = total
    while remaining > 4 * max_run:
        run = int(rng.choice(lengths, p=probability))
        runs.append(run)
        remaining -= run

    # finish with a short composition of the right parity
    for _ in range(10000):
        tail = []
        left = remaining
        while left > max_run and len(tail) < 16:
            run = int(rng.choice(lengths, p=probability))
            if left - run < min_run:
                break
            tail.append(run)
            left -= run
        if min_run <= left <= max_run:
            tail.append(left)
            if (len(runs) + len(tail)) % 2 == count_parity:
                return runs + tail
    raise ValueError(f"cannot fill {total} bits with runs in [{min_run}, {max_run}]")


# test pattern of the quality monitor

def prbs7(count):
    state = PRBS_SEED
    out = np.empty(count, dtype=np.int8)
    for m in range(count):
        out[m] = state & 1
        state = ((state << 1) & 0x7F) | (((state >> 6) ^ (state >> 5)) & 1)
    return out


def pattern_bits(length, min_run):
    if min_run not in (2, 3):
        raise ValueError("the test pattern needs a minimum run of 2 or 3")
    generator = prbs7(-(-length // min_run))
    return np.repeat(generator, min_run)[:length]


def flip_pattern(bits, syncs, flips):
    """Each flip is [frame, bit, length], bit counted from the first bit of that frame's mark."""
    for frame, bit, length in flips:
        if frame >= syncs.size:
            raise ValueError(f"pattern flip in frame {frame}, the channel has {syncs.size}")
        start = int(syncs[frame]) + bit
        if start + length > bits.size:
            raise ValueError(f"pattern flip at bit {start} runs past the channel")
        bits[start:start + length] ^= 1


def make_bits(params, rng):
    sync = np.array([int(c) for c in params.sync_pattern], dtype=np.int8)
    sync_runs = run_lengths(sync)
    if sync_runs.min() < params.min_run:
        raise ValueError("sync pattern violates the minimum run")
    if params.frame_len <= sync.size + 2 * params.min_run:
        raise ValueError("frame too short for its sync")
    lengths, probability = run_distribution(params)

    first_sync = params.first_sync
    if first_sync is None:
        first_sync = int(rng.integers(params.frame_len // 2, params.frame_len))
    bits = []
    syncs = []

    # lead-in before the first sync
    last_sync_bit = 1 - sync[0]
    polarity = int(rng.integers(2))
    if first_sync > 0:
        parity = 1 if polarity == last_sync_bit else 0
        if first_sync < params.min_run:
            raise ValueError("first sync too early")
        for run in fill_runs(rng, first_sync, parity, lengths, probability):
            bits.extend([polarity] * run)
            polarity ^= 1

    # frames: sync then data, every junction at least a minimum run
    while len(bits) < params.bits:
        # a damaged mark is written inverted, so no window position can match it
        mark = 1 - sync if len(syncs) in params.damaged_syncs else sync
        syncs.append(len(bits))
        bits.extend(mark.tolist())
        data_len = params.frame_len - sync.size
        if params.test_pattern:
            bits.extend(pattern_bits(data_len, params.min_run).tolist())
            continue
        start = 1 - int(sync[-1])
        end = 1 - int(sync[0])
        parity = 1 if start == end else 0
        polarity = start
        for run in fill_runs(rng, data_len, parity, lengths, probability):
            bits.extend([polarity] * run)
            polarity ^= 1

    bits = np.array(bits[:params.bits], dtype=np.int8)
    syncs = np.array([s for s in syncs if s + sync.size <= params.bits], dtype=np.int64)
    if params.pattern_flips:
        if not params.test_pattern:
            raise ValueError("pattern_flips needs test_pattern")
        flip_pattern(bits, syncs, params.pattern_flips)
    return bits, syncs


# optical step response

def step_table(params, samples_per_bit):
    if params.response == "gaussian":
        sigma = params.pw50_bits * samples_per_bit / (2.0 * math.sqrt(2.0 * math.log(2.0)))
        half_width = 6.0 * sigma
        grid = np.linspace(-half_width, half_width, 4001)
        return grid, 0.5 * (1.0 + special.erf(grid / (sigma * math.sqrt(2.0))))

    if params.response == "braat_hopkins":
        cutoff = params.cutoff_per_bit / samples_per_bit
        half_width = 12.0 / cutoff
        grid = np.linspace(-half_width, half_width, 8001)
        nu = np.linspace(0.0, 1.0, 2001)
        mtf = (2.0 / math.pi) * (np.arccos(nu) - nu * np.sqrt(1.0 - nu ** 2))
        freq = nu * cutoff
        # step = 1/2 + int mtf(f) sin(2 pi f t) / (pi f) df, with the f = 0 limit taken as 2 t
        kernel = np.where(freq[None, :] > 0.0,
                          np.sin(2.0 * math.pi * freq[None, :] * grid[:, None])
                          / (math.pi * np.maximum(freq[None, :], 1e-30)),
                          2.0 * grid[:, None])
        step = 0.5 + integrate.trapezoid(mtf[None, :] * kernel, freq, axis=1)

        # the truncated tails leave a small error at the window ends; tie them to 0 and 1
        ramp = (grid + half_width) / (2.0 * half_width)
        step = step - (1.0 - ramp) * step[0] - ramp * (step[-1] - 1.0)
        return grid, step

    raise ValueError(f"unknown response {params.response}")


# defects

def defect_list(params, rng):
    defects = [dict(item) for item in params.defects]
    spec = params.random_dropouts
    if spec:
        position = int(spec.get("start_after", 4000))
        for _ in range(int(spec["count"])):
            length = int(rng.integers(spec.get("min_length", 200), spec.get("max_length", 5000) + 1))
            gap = int(spec.get("min_gap", 3000))
            position += int(rng.integers(gap, 2 * gap + 1))
            if position + length >= params.bits:
                break
            defects.append({"type": "dropout", "start": position, "length": length,
                            "depth": spec.get("depth", 0.1), "onset": spec.get("onset", 16)})
            position += length
    for item in defects:
        item.setdefault("onset", 16 if item["type"] == "dropout" else 256)
    return sorted(defects, key=lambda item: item["start"])


def ramp(times, start, length):
    if length <= 0:
        return (times >= start).astype(float)
    position = np.clip((times - start) / length, 0.0, 1.0)
    return 0.5 - 0.5 * np.cos(math.pi * position)


def defect_shapes(defects, times, samples_per_bit, bit0_time, to_time=None):
    """Returns amplitude factor, gain factor and level offset at every sample time."""
    amplitude = np.ones_like(times)
    level = np.zeros_like(times)
    if to_time is None:
        to_time = lambda bit: bit0_time + bit * samples_per_bit
    for item in defects:
        start = to_time(item["start"])
        end = to_time(item["start"] + item["length"])
        onset = item["onset"] * samples_per_bit
        if item["type"] in ("dropout", "fade"):
            inside = ramp(times, start, onset) * (1.0 - ramp(times, end - onset, onset))
            amplitude *= 1.0 - (1.0 - item["depth"]) * inside
            level += item.get("centre", 0.0) * inside
        elif item["type"] == "drift":
            progress = ramp(times, start, end - start)
            amplitude *= 10.0 ** (item.get("gain_db", 0.0) * progress / 20.0)
            level += item.get("centre", 0.0) * progress
        else:
            raise ValueError(f"unknown defect type {item['type']}")
    return amplitude, level


# timing events

def track_events(items, track):
    """Events of one track: those without a track apply to every track."""
    kept = []
    for item in items:
        if item.get("track") is None or item["track"] == track:
            kept.append({key: value for key, value in item.items() if key != "track"})
    return kept


def timing_events(params):
    """Phase jumps and rate steps of the channel, in bit order."""
    events = []
    for item in params.phase_jumps:
        if not -1.0 < float(item["fraction"]) < 1.0:
            raise ValueError("a phase jump is a fraction of a bit, below one in magnitude")
        events.append({"kind": "jump", "bit": int(item["bit"]), "value": float(item["fraction"])})
    for item in params.rate_steps:
        if float(item["offset"]) <= -0.5:
            raise ValueError("a rate step needs a bit rate above half the nominal")
        events.append({"kind": "step", "bit": int(item["bit"]), "value": float(item["offset"])})
    for item in events:
        if not 0 < item["bit"] < params.bits:
            raise ValueError(f"timing event at bit {item['bit']} outside the channel")
    return sorted(events, key=lambda item: item["bit"])


def bit_times(params, samples_per_bit, bit0_time, count):
    """Transmission time in samples of bits 0 to count - 1 and the samples per bit after
    each event. A jump delays every later bit by its fraction of the bit period there, and a
    step sets the bit period of every later bit."""
    times = bit0_time + np.arange(count) * samples_per_bit
    period = samples_per_bit
    applied = []
    for item in timing_events(params):
        bit = item["bit"]
        if item["kind"] == "jump":
            times[bit:] += item["value"] * period
        else:
            period = params.osr / (1.0 + item["value"])
            times[bit:] = times[bit] + np.arange(count - bit) * period
        applied.append(dict(item, time=float(times[bit]), samples_per_bit=period))
    return times, applied


def time_of_bit(times, index):
    """Times of whole bit indices, extended past the table at its last bit period."""
    index = np.asarray(index)
    last = times.size - 1
    period = times[-1] - times[-2]
    inside = times[np.clip(index, 0, last)]
    return np.where(index > last, times[-1] + (index - last) * period, inside)


# waveform

@dataclass
class Track:
    bits: np.ndarray
    syncs: np.ndarray
    levels: np.ndarray
    steps: np.ndarray
    edge_times: np.ndarray
    samples_per_bit: float
    bit0_time: float
    times: np.ndarray | None = None
    events: list = field(default_factory=list)

    def bit_time(self, index):
        if self.times is None:
            return self.bit0_time + np.asarray(index) * self.samples_per_bit
        return time_of_bit(self.times, index)


def draw_track(params):
    """Data, phase and jittered transitions of one track, with the generator left where the
    defects and the noise continue."""
    rng = np.random.default_rng(params.seed)
    bits, syncs = make_bits(params, rng)

    samples_per_bit = params.osr / (1.0 + params.freq_offset)
    phase = params.phase if params.phase is not None else float(rng.random())
    bit0_time = -phase * samples_per_bit

    # transitions with jitter
    levels = 2.0 * bits - 1.0
    edges = np.flatnonzero(np.diff(bits)) + 1
    steps = levels[edges] - levels[edges - 1]
    times = None
    events = []
    if params.phase_jumps or params.rate_steps:
        times, events = bit_times(params, samples_per_bit, bit0_time, bits.size + 1)
        edge_times = times[edges]
    else:
        edge_times = bit0_time + edges * samples_per_bit
    if params.jitter_rms > 0:
        edge_times = edge_times + rng.normal(0.0, params.jitter_rms * samples_per_bit, edge_times.size)
        edge_times = np.sort(edge_times)
    return rng, Track(bits=bits, syncs=syncs, levels=levels, steps=steps, edge_times=edge_times,
                      samples_per_bit=samples_per_bit, bit0_time=bit0_time, times=times,
                      events=events)


def superpose(track, times, grid, step):
    """Sum of the step responses of the transitions near each sample time."""
    half_width = grid[-1]
    edge_times = track.edge_times
    steps = track.steps
    first = np.searchsorted(edge_times, times - half_width)
    last = np.searchsorted(edge_times, times + half_width)
    span = int((last - first).max()) if times.size else 0
    signal = track.levels[0] + np.concatenate(([0.0], np.cumsum(steps)))[first]
    padded_steps = np.concatenate((steps, np.zeros(span + 1)))
    padded_times = np.concatenate((edge_times, np.full(span + 1, np.inf)))
    for offset in range(span):
        index = first + offset
        delta = times - padded_times[index]
        weight = np.interp(delta, grid, step, left=0.0, right=1.0)
        signal += padded_steps[index] * weight
    return signal


def synthesize(params):
    rng, track = draw_track(params)
    samples_per_bit = track.samples_per_bit
    bit0_time = track.bit0_time

    count = int(math.floor(float(track.bit_time(track.bits.size)) / SAMPLES_PER_CYCLE)) - 1
    times = np.arange(count * SAMPLES_PER_CYCLE, dtype=float)
    grid, step = step_table(params, samples_per_bit)
    signal = superpose(track, times, grid, step)

    defects = defect_list(params, rng)
    amplitude, level = defect_shapes(defects, times, samples_per_bit, bit0_time, track.bit_time)
    clean = params.amplitude * signal * amplitude + params.offset + level

    # noise referred to the band up to half the bit rate
    if params.snr_db is None:
        sigma = 0.0
        noisy = clean.copy()
    else:
        band_sigma = params.amplitude / 10.0 ** (params.snr_db / 20.0)
        sigma = band_sigma * math.sqrt(samples_per_bit)
        noisy = clean + rng.normal(0.0, sigma, clean.size)

    return ChannelCase(params=params, bits=track.bits, syncs=track.syncs, samples=noisy, clean=clean,
                       noise_sigma=sigma, samples_per_bit=samples_per_bit,
                       bit0_time=bit0_time, defects=defects, times=track.times,
                       events=track.events)


# adjacent tracks

def track_params(params, track):
    """Single-track parameters of track (-1 to tracks), each with a seed and bit rate of its own."""
    rates = params.track_rates if params.track_rates is not None else [0.0] * (params.tracks + 2)
    if len(rates) != params.tracks + 2:
        raise ValueError(f"track_rates needs {params.tracks + 2} entries, tracks -1 to {params.tracks}")
    # track -1 takes the seed after the outer track, so that every seed stays positive
    seed_index = track if track >= 0 else params.tracks + 1

    # a rate step moves the whole head, so each track keeps its own difference to it
    steps = [dict(item, offset=item["offset"] + rates[track + 1])
             for item in track_events(params.rate_steps, track)]
    return replace(params, seed=params.seed + TRACK_SEED_STEP * seed_index,
                   freq_offset=params.freq_offset + rates[track + 1], tracks=None,
                   track_rates=None, xtalk_db=None, xtalk_skew=None, xtalk_width=1.0,
                   xtalk_sign=1.0, phase_jumps=track_events(params.phase_jumps, track),
                   rate_steps=steps, defects=track_events(params.defects, track))


def beam_skews(params):
    if params.xtalk_skew is None:
        return [[0.0, 0.0]] * params.tracks
    skews = [list(pair) for pair in params.xtalk_skew]
    if len(skews) == 1:
        skews = skews * params.tracks
    if len(skews) != params.tracks or any(len(pair) != 2 for pair in skews):
        raise ValueError("xtalk_skew needs one [left, right] pair, or one per beam")
    return skews


def crosstalk_term(params, source, case, skew):
    """Track source as it leaks into the beam of case, skew bits of that beam later than its
    own beam reads it."""
    rng, track = draw_track(source)
    defects = defect_list(source, rng)

    # the leak has its own response, wider or narrower than the read spot
    shape = replace(source, pw50_bits=source.pw50_bits * params.xtalk_width,
                    cutoff_per_bit=source.cutoff_per_bit / params.xtalk_width)
    grid, step = step_table(shape, track.samples_per_bit)
    times = np.arange(case.samples.size, dtype=float) - skew * case.samples_per_bit
    signal = superpose(track, times, grid, step)
    amplitude, _ = defect_shapes(defects, times, track.samples_per_bit, track.bit0_time,
                                 track.bit_time)
    gain = params.xtalk_sign * 10.0 ** (params.xtalk_db / 20.0)
    return gain * source.amplitude * signal * amplitude


def synthesize_tracks(params):
    """One case per beam of a head reading tracks 0 to tracks - 1. Beam b reads track b, and
    tracks b - 1 and b + 1 leak into it, including tracks -1 and tracks that no beam reads."""
    if not params.tracks or params.tracks < 1:
        raise ValueError("synthesize_tracks needs tracks")
    skews = beam_skews(params)
    cases = []
    for beam in range(params.tracks):
        case = synthesize(track_params(params, beam))
        case.track = beam
        if params.xtalk_db is not None:
            for side, neighbour in enumerate((beam - 1, beam + 1)):
                term = crosstalk_term(params, track_params(params, neighbour), case, skews[beam][side])
                case.crosstalk[neighbour] = term
                case.skews[neighbour] = float(skews[beam][side])
                case.samples = case.samples + term
                case.clean = case.clean + term
        cases.append(case)
    return cases


# files

def write_case(case, prefix):
    prefix = Path(prefix)
    prefix.parent.mkdir(parents=True, exist_ok=True)
    pairs = case.samples.reshape(-1, SAMPLES_PER_CYCLE)
    np.savetxt(f"{prefix}.wave", pairs, fmt="%.4f")
    np.savetxt(f"{prefix}.bits", case.bits, fmt="%d")
    sync_len = len(case.params.sync_pattern)
    with open(f"{prefix}.sync", "w") as handle:
        for frame, start in enumerate(case.syncs):
            handle.write(f"{frame} {start} {start + sync_len} {int(case.bit_cycle(start))}\n")
    with open(f"{prefix}.defects", "w") as handle:
        for item in case.defects:
            start = item["start"]
            end = start + item["length"]
            handle.write(f"{item['type']} {start} {end} {int(case.bit_cycle(start))} "
                         f"{int(case.bit_cycle(end))} {item.get('depth', 1.0)}\n")
    # one line per timing event: kind, bit, its line, its time in samples, the samples per bit
    # from there on and the jump in bits or the new rate offset
    with open(f"{prefix}.events", "w") as handle:
        for item in case.events:
            handle.write(f"{item['kind']} {item['bit']} {int(case.bit_cycle(item['bit']))} "
                         f"{item['time']:.6f} {item['samples_per_bit']:.9f} {item['value']:.6f}\n")
    meta = {
        "params": case.params.__dict__,
        "samples_per_bit": case.samples_per_bit,
        "bit0_time": case.bit0_time,
        "noise_sigma": case.noise_sigma,
        "cycles": int(pairs.shape[0]),
        "defects": case.defects,
        "events": case.events,
    }
    if case.track is not None:
        meta["track"] = case.track
        meta["crosstalk"] = [{"track": track, "skew": case.skews[track],
                              "rms": float(np.sqrt(np.mean(term ** 2)))}
                             for track, term in case.crosstalk.items()]
    with open(f"{prefix}.json", "w") as handle:
        json.dump(meta, handle, indent=1)


def load_params(path):
    with open(path) as handle:
        return ChannelParams.from_dict(json.load(handle))


def main():
    parser = argparse.ArgumentParser(description="optical channel waveform")
    parser.add_argument("case", help="parameter file (JSON)")
    parser.add_argument("--out", required=True,
                        help="output prefix; {beam} stands for the beam of a multi-track case")
    parser.add_argument("--seed", type=int, help="overrides the seed of the case")
    args = parser.parse_args()
    params = load_params(args.case)
    if args.seed is not None:
        params.seed = args.seed
    if params.tracks:
        cases = synthesize_tracks(params)
        template = args.out if "{beam}" in args.out else args.out + "_beam{beam}"
        prefixes = [template.format(beam=beam) for beam in range(len(cases))]
    else:
        cases = [synthesize(params)]
        prefixes = [args.out]
    for case, prefix in zip(cases, prefixes):
        write_case(case, prefix)
        print(f"{prefix}: {case.bits.size} bits, {case.samples.size // 2} cycles, "
              f"{case.syncs.size} syncs, {len(case.defects)} defects")


if __name__ == "__main__":
    main()
