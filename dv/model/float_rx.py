#!/usr/bin/env python3
import argparse
import json
import math
from dataclasses import dataclass, replace

import numpy as np

import channel

LEVEL_SHIFT = 2


@dataclass
class ReceiverParams:
    target: tuple = (3, 4, 4, 3)
    min_run: int = 3
    adc_bits: int | None = 8
    agc_target: float = 48.0
    agc_block: int = 32
    agc_step: float = 0.02
    offset_step: float = 0.02
    track_decay: float = 0.02
    preeq_taps: int | None = None
    preeq_coef: list | None = None
    exp_phase: float | None = None
    pd_amp_thr: float = 2.0
    kp: float = 0.08
    ki: float = 0.002
    fd_window: int = 32
    fd_gain: float = 0.5
    fd_lock: float = 0.02
    lms_taps: int = 11
    lms_mu: float = 2.0 ** -18
    lms_settle: int = 1000
    lms_depth: int = 8
    path_depth: int = 48
    sova_window: int = 28
    use_defect_hold: bool = True


@dataclass
class ReceiverResult:
    bits: np.ndarray
    reliability: np.ndarray
    samples: np.ndarray
    strobe_times: np.ndarray
    period: np.ndarray
    lock_strobe: int
    preeq_coef: np.ndarray
    lms_coef: np.ndarray


def target_taps(params):
    return np.array(params.target, dtype=float)


def target_levels(taps, window):
    """Noiseless level for the newest-first bit window."""
    return 4.0 * sum(t * (2 * b - 1) for t, b in zip(taps, window))


# pre-equalizer design

def raised_cosine(t, rolloff=0.5):
    t = np.asarray(t, dtype=float)
    denominator = 1.0 - (2.0 * rolloff * t) ** 2
    safe = np.where(np.abs(denominator) < 1e-9, 1.0, denominator)
    value = np.sinc(t) * np.cos(math.pi * rolloff * t) / safe
    limit = (math.pi / 4.0) * np.sinc(1.0 / (2.0 * rolloff))
    return np.where(np.abs(denominator) < 1e-9, limit, value)


def desired_signal(bits, taps, times, bit0_time, samples_per_bit, delay):
    """Target-shaped waveform whose value at strobe k + delay equals the PR level of bit k."""
    levels = 2.0 * bits - 1.0
    out = np.zeros_like(times)
    position = (times - bit0_time) / samples_per_bit - 0.5 - delay
    nearest = np.floor(position).astype(int)
    for lag in range(-10, 12):
        index = nearest - lag
        valid = (index >= 0) & (index < bits.size)
        pulse = np.zeros_like(times)
        for i, t in enumerate(taps):
            pulse += t * raised_cosine(position - index - i)
        out += np.where(valid, levels[np.clip(index, 0, bits.size - 1)], 0.0) * pulse
    return 4.0 * out


def design_preeq(channel_params, receiver_params, bits=6000):
    """Wiener fit of the pre-equalizer from the channel at nominal gain to the target shape."""
    osr = channel_params.osr
    taps_count = receiver_params.preeq_taps or (17 if osr == 4 else 33)
    decimation = osr // 4
    training = replace(channel_params, bits=bits, snr_db=None, jitter_rms=0.0, freq_offset=0.0,
                       phase=0.0, defects=[], random_dropouts=None, offset=0.0,
                       seed=channel_params.seed + 7919)
    case = channel.synthesize(training)
    scale = receiver_params.agc_target / channel_params.amplitude
    x = case.clean * scale
    # regularize with the channel noise, floored at the ADC step
    snr_db = min(channel_params.snr_db if channel_params.snr_db is not None else 40.0, 40.0)
    noise = (receiver_params.agc_target / 10.0 ** (snr_db / 20.0)) ** 2 * osr
    noise = max(noise, 1.0 / 12.0)

    times = np.arange(x.size, dtype=float)
    rows = np.lib.stride_tricks.sliding_window_view(x, taps_count)[:, ::-1]
    row_times = times[taps_count - 1:]
    keep = slice(200, rows.shape[0] - 200, decimation)
    rows = rows[keep]
    row_times = row_times[keep]
    correlation = rows.T @ rows + noise * rows.shape[0] * np.eye(taps_count)
    taps = target_taps(receiver_params)

    best = None
    for step in range(-osr, 4 * osr):
        delay = step / osr
        desired = desired_signal(case.bits, taps, row_times, case.bit0_time,
                                 case.samples_per_bit, delay)
        coef = np.linalg.solve(correlation, rows.T @ desired)
        error = np.mean((rows @ coef - desired) ** 2)
        if best is None or error < best[0]:
            best = (error, coef)
    return best[1]


# front end

def adc(samples, gain_db, offset, bits):
    value = samples * 10.0 ** (gain_db / 20.0) + offset
    if bits is None:
        return value
    top = 2 ** (bits - 1)
    return np.clip(np.round(value), -top, top - 1)


def agc(samples, params, hold):
    """Peak and bottom trackers driving a dB-linear gain and an offset, updated per block."""
    out = np.empty_like(samples)
    gain_db = 0.0
    offset = 0.0
    peak = params.agc_target
    bottom = -params.agc_target
    block = params.agc_block
    decay = params.track_decay
    for start in range(0, samples.size, block):
        chunk = adc(samples[start:start + block], gain_db, offset, params.adc_bits)
        out[start:start + block] = chunk
        for value in chunk:
            peak = value if value > peak else peak - decay
            bottom = value if value < bottom else bottom + decay
        if hold[start]:
            continue
        envelope = max(peak - bottom, 1.0)
        gain_db += params.agc_step * 20.0 * math.log10(2.0 * params.agc_target / envelope)
        gain_db = min(max(gain_db, -13.0), 12.9)
        offset -= params.offset_step * (peak + bottom) / 2.0
    return out


def preequalize(samples, coef, osr):
    filtered = np.convolve(samples, coef)[:samples.size]
    return filtered[::osr // 4]


# timing recovery

def cubic(z, base, mu):
    xm1, x0, x1, x2 = z[base - 1], z[base], z[base + 1], z[base + 2]
    c0 = x0
    c1 = -xm1 / 3.0 - x0 / 2.0 + x1 - x2 / 6.0
    c2 = xm1 / 2.0 - x0 + x1 / 2.0
    c3 = -xm1 / 6.0 + x0 / 2.0 - x1 / 2.0 + x2 / 6.0
    return ((c3 * mu + c2) * mu + c1) * mu + c0


def recover_timing(z, params, hold, exp_phase):
    """NCO at nominal 4 samples per bit with a run-length frequency detector for pull-in,
    then a zero-crossing phase detector and a PI loop."""
    z = z.tolist()
    hold = hold.tolist()
    tau = 2.0
    period = 4.0
    integral = 0.0
    locked = False
    lock_strobe = -1
    fd_sum = 0.0
    fd_count = 0
    last_cross = None
    scan = 1
    strobes = []
    times = []
    periods = []
    average = 4.0
    while tau + period + 3 < len(z):
        tau += period
        base = int(tau)
        strobes.append(cubic(z, base, tau - base))
        times.append(tau)
        periods.append(period)

        # crossings up to the new strobe
        error = 0.0
        crossings = 0
        while scan <= base:
            a, b = z[scan - 1], z[scan]
            if (a < 0.0) != (b < 0.0) and max(abs(a), abs(b)) >= params.pd_amp_thr:
                cross = scan - 1 + a / (a - b)
                grid = (cross - tau) / period - exp_phase
                error += grid - round(grid)
                crossings += 1
                if last_cross is not None:
                    run = (cross - last_cross) / period
                    whole = round(run)
                    if whole >= 1:
                        fd_sum += (run - whole) / whole
                        fd_count += 1
                last_cross = cross
            scan += 1

        if hold[min(base, len(hold) - 1)]:
            period = average
            continue

        # pull-in then phase tracking
        if not locked:
            if fd_count >= params.fd_window:
                residual = fd_sum / fd_count
                period *= 1.0 + params.fd_gain * residual
                fd_sum = 0.0
                fd_count = 0
                if abs(residual) < params.fd_lock:
                    locked = True
                    lock_strobe = len(strobes)
                    integral = period - 4.0
        elif crossings:
            error /= crossings
            integral += params.ki * error * 4.0
            period = 4.0 + integral
            tau += params.kp * error * 4.0
        average += (period - average) / 8192.0 if locked else (period - average)
    return (np.array(strobes), np.array(times), np.array(periods), lock_strobe)


# detector

def trellis(taps, min_run):
    """Memory-4 trellis pruned for the minimum run."""
    forbidden = ["010", "101"] + (["0110", "1001"] if min_run >= 3 else [])

    def allowed(word):
        return not any(pattern in word for pattern in forbidden)

    states = [s for s in range(16) if allowed(format(s, "04b"))]
    index = {s: i for i, s in enumerate(states)}
    branches = []
    for s in states:
        for bit in (0, 1):
            word = format(s, "04b") + str(bit)
            if allowed(word):
                # window newest first: b_k, b_k-1, ...
                window = [int(c) for c in reversed(word)]
                level = target_levels(taps, window)
                branches.append((index[s], index[((s << 1) | bit) & 15], bit, level))
    return len(states), branches


def detect(samples, params, hold):
    """Register-exchange Viterbi with Hagenauer reliabilities, decision at fixed depth, and
    an LMS post-equalizer driven by tentative decisions at lms_depth."""
    taps = target_taps(params)
    count, branches = trellis(taps, params.min_run)
    incoming = [[] for _ in range(count)]
    for source, dest, bit, level in branches:
        incoming[dest].append((source, bit, level))

    depth = params.path_depth
    window = params.sova_window
    metric = [0.0] * count
    paths = [0] * count
    reliability = [[math.inf] * (depth + 1) for _ in range(count)]
    lms = np.zeros(params.lms_taps)
    centre = params.lms_taps // 2
    lms[centre] = 1.0
    history = np.zeros(params.lms_taps)
    pending = []
    out_bits = np.zeros(samples.size, dtype=np.int8)
    out_rel = np.zeros(samples.size)
    mask = (1 << (depth + 1)) - 1
    window_mask = (1 << window) - 1
    for k, value in enumerate(samples):
        history = np.roll(history, 1)
        history[0] = value
        y = float(lms @ history)
        pending.append((history.copy(), y))

        new_metric = [0.0] * count
        new_paths = [0] * count
        new_rel = [None] * count
        for dest in range(count):
            candidates = [(metric[s] + (y - level) ** 2, s, bit) for s, bit, level in incoming[dest]]
            candidates.sort()
            best_metric, source, bit = candidates[0]
            new_metric[dest] = best_metric
            path = ((paths[source] << 1) | bit) & mask
            new_paths[dest] = path
            rel = [math.inf] + reliability[source][:-1]
            for other_metric, other_source, other_bit in candidates[1:]:
                delta = other_metric - best_metric
                other = ((paths[other_source] << 1) | other_bit) & mask
                differ = (path ^ other) & window_mask
                while differ:
                    position = (differ & -differ).bit_length() - 1
                    if delta < rel[position]:
                        rel[position] = delta
                    differ &= differ - 1
            new_rel[dest] = rel
        floor = min(new_metric)
        metric = [m - floor for m in new_metric]
        paths = new_paths
        reliability = new_rel
        best = metric.index(0.0)

        # tentative decisions and LMS
        if k >= params.lms_depth + len(taps):
            old_history, old_y = pending[-1 - params.lms_depth]
            bits_window = [(paths[best] >> (params.lms_depth + i)) & 1 for i in range(len(taps))]
            error = old_y - target_levels(taps, bits_window)
            if not hold[k - params.lms_depth]:
                lms -= params.lms_mu * error * old_history
        if len(pending) > params.lms_depth + 1:
            pending.pop(0)

        if k >= depth:
            out_bits[k - depth] = (paths[best] >> depth) & 1
            out_rel[k - depth] = min(reliability[best][depth], 1e9)
    return out_bits, out_rel, lms


# top

def receive(case, params):
    osr = case.params.osr
    if params.exp_phase is None:
        params = replace(params, exp_phase=0.0 if len(params.target) % 2 == 0 else 0.5)
    coef = np.asarray(params.preeq_coef if params.preeq_coef is not None
                      else design_preeq(case.params, params))

    hold_samples = np.zeros(case.samples.size, dtype=bool)
    if params.use_defect_hold:
        times = np.arange(case.samples.size)
        for item in case.defects:
            start = case.bit_time(item["start"]) - 16 * case.samples_per_bit
            end = case.bit_time(item["start"] + item["length"]) + 16 * case.samples_per_bit
            hold_samples |= (times >= start) & (times < end)

    raw = agc(case.samples, params, hold_samples)
    z = preequalize(raw, coef, osr)
    hold_z = hold_samples[::osr // 4][:z.size]
    strobes, times, periods, lock = recover_timing(z, params, hold_z, params.exp_phase)
    hold_strobes = hold_z[np.minimum(times.astype(int), hold_z.size - 1)]

    # adaptation starts after phase lock
    settle = strobes.size if lock < 0 else lock + params.lms_settle
    hold_strobes[:settle] = True
    bits, rel, lms = detect(strobes, params, hold_strobes)
    usable = max(strobes.size - params.path_depth, 0)
    return ReceiverResult(bits=bits[:usable], reliability=rel[:usable], samples=strobes,
                          strobe_times=times, period=periods, lock_strobe=lock,
                          preeq_coef=coef, lms_coef=lms)


# error counting

def align(sent, detected, start, length=2000, search=400):
    """Bit offset such that detected[i] matches sent[i + offset] best near strobe start."""
    segment = detected[start:start + length].astype(int)
    best = None
    for offset in range(-search, search + 1):
        lo = start + offset
        if lo < 0 or lo + segment.size > sent.size:
            continue
        errors = int(np.count_nonzero(sent[lo:lo + segment.size] != segment))
        if best is None or errors < best[1]:
            best = (offset, errors)
    return best


def count_errors(sent, detected, skip, block=4000):
    """Errors after skip, with the alignment re-found per block so a slip is counted once."""
    errors = 0
    total = 0
    slips = 0
    offset = None
    for start in range(skip, detected.size - block, block):
        found = align(sent, detected, start, length=block, search=40 if offset is not None else 400)
        if found is None:
            break
        if offset is not None and found[0] != offset:
            slips += 1
        offset = found[0]
        errors += found[1]
        total += block
    return errors, total, slips


def ber_point(channel_params, receiver_params, skip=6000):
    case = channel.synthesize(channel_params)
    result = receive(case, receiver_params)
    errors, total, slips = count_errors(case.bits, result.bits, max(skip, result.lock_strobe + 2000))
    return {"snr_db": channel_params.snr_db, "errors": errors, "bits": total,
            "ber": errors / total if total else float("nan"), "slips": slips,
            "lock_strobe": result.lock_strobe}


def main():
    parser = argparse.ArgumentParser(description="floating-point receiver, BER versus SNR")
    parser.add_argument("case", help="channel parameter file (JSON)")
    parser.add_argument("--snr", type=float, nargs="+", required=True)
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--receiver", help="receiver parameter file (JSON)")
    parser.add_argument("--out", help="result file (JSON)")
    args = parser.parse_args()
    channel_params = channel.load_params(args.case)
    receiver_params = ReceiverParams()
    if args.receiver:
        with open(args.receiver) as handle:
            receiver_params = ReceiverParams(**json.load(handle))
    points = []
    for snr in args.snr:
        point = ber_point(replace(channel_params, snr_db=snr, bits=args.bits), receiver_params)
        points.append(point)
        print(f"snr {snr:5.2f} dB  ber {point['ber']:.3e}  errors {point['errors']}  "
              f"bits {point['bits']}  slips {point['slips']}  lock {point['lock_strobe']}")
    if args.out:
        with open(args.out, "w") as handle:
            json.dump(points, handle, indent=1)


if __name__ == "__main__":
    main()
