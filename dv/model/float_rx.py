#!/usr/bin/env python3
import argparse
import json
import math
from dataclasses import dataclass, replace

import numpy as np

import channel

LEVEL_SHIFT = 2
PULL_IN = 0
ACQUIRE = 1
TRACK = 2

# phasor table of the head frequency pull-in, 64 steps over a nominal period of 4 samples
PHASOR_STEPS = 64
PHASOR_AMPLITUDE = 127
PHASOR_TABLE = [complex(round(PHASOR_AMPLITUDE * math.cos(2.0 * math.pi * p / PHASOR_STEPS)),
                        round(PHASOR_AMPLITUDE * math.sin(2.0 * math.pi * p / PHASOR_STEPS)))
                for p in range(PHASOR_STEPS)]
NCO_ONE = 2 ** 21


@dataclass
class ReceiverParams:
    target: tuple = (3, 4, 4, 3)
    min_run: int = 3
    adc_bits: int | None = 8
    agc_target: float = 48.0
    attack_shift: int = 2
    decay_shift: int = 8
    loop_decim: int = 2
    gain_acq_shift: int = 2
    gain_trk_shift: int = 6
    offset_acq_shift: int = 2
    offset_trk_shift: int = 7
    lock_window: float = 24.0
    preeq_taps: int | None = None
    preeq_coef: list | None = None
    exp_phase: float | None = None
    pd_amp_thr: float = 4.0
    kp_acq_shift: int = 2
    kp_trk_shift: int = 5
    ki_acq_shift: int = 9
    ki_trk_shift: int = 12
    fd_win_shift: int = 6
    fd_lock_thr: float = 128 / 2 ** 13
    ph_lock_thr: float = 1.0
    ph_exit_thr: float = 1.0
    ph_exit_shift: int = 5
    fd_grid_thr: float = 1.0
    fd_same_direction: bool = False
    fd_short_drop: bool = False
    fd_grid_drop: bool = False
    fd_block_shift: int = 0
    fd_phasor_fixed: bool = False
    favg_shift: int = 13
    settle_en: bool = False
    settle_shift: int = 6
    settle_thr: float = 32 * 32 / 2 ** 21
    lms_taps: int = 11
    lms_mu: float = 2.0 ** -20
    lms_leak: float = 2.0 ** -20
    lms_settle: int = 0
    lms_depth: int = 8
    path_depth: int = 48
    sova_window: int = 28
    use_defect_hold: bool = True
    xtc_taps: int = 5
    xtc_mu: float = 2.0 ** -21
    xtc_leak: float = 2.0 ** -24
    xtc_skew: tuple = (0, 0)
    xtc_subtract: bool = True


@dataclass
class ReceiverResult:
    bits: np.ndarray
    reliability: np.ndarray
    samples: np.ndarray
    strobe_times: np.ndarray
    period: np.ndarray
    lock_strobe: int
    track_exits: list
    track_entries: list
    preeq_coef: np.ndarray
    lms_coef: np.ndarray
    xtc_coef: list | None = None
    residual: np.ndarray | None = None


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
                       phase_jumps=[], rate_steps=[], seed=channel_params.seed + 7919)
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


def agc(samples, params, hold, osr, gains=None):
    """Peak and bottom trackers with the dB gain loop and the offset loop of the front end,
    one pair per cycle, closed through the VGA and offset DAC. The linear gain of every cycle
    is written to gains when it is given."""
    pairs = samples.reshape(-1, 2)
    out = np.empty_like(pairs)
    m = 1 if osr == 8 else 0
    period = 1 << (params.loop_decim + 2 + m)
    attack = 2.0 ** -params.attack_shift
    decay = 2.0 ** -(max(params.decay_shift, 3) + m)
    target = 2.0 * params.agc_target
    code_db = 26.0 / 256.0
    gain = 0.0
    offset = 0.0
    peak = bottom = 0.0
    locks = {"gain": [0, 0], "offset": [0, 0]}
    warm = 64 << m
    for t, pair in enumerate(pairs):
        chunk = adc(pair, gain * code_db, offset / 2.0, params.adc_bits)
        out[t] = chunk
        if gains is not None:
            gains[t] = 10.0 ** (gain * code_db / 20.0)
        span = peak - bottom
        high, low = max(chunk), min(chunk)
        peak = peak + (high - peak) * attack if high > peak else peak - span * decay
        bottom = bottom + (low - bottom) * attack if low < bottom else bottom + span * decay
        if t < warm or (t + 1) % period or hold[2 * t]:
            continue

        # one update per loop period, in gain code steps and half-LSB offset steps
        error = 20.0 * math.log10(target / max(peak - bottom, 1.0)) / code_db
        centre = peak + bottom
        for name, value in (("gain", error), ("offset", centre)):
            lock, count = locks[name]
            if (abs(value) <= params.lock_window) != bool(lock):
                lock, count = (1 - lock, 0) if count == 3 else (lock, count + 1)
            else:
                count = 0
            locks[name] = [lock, count]
        shift = params.gain_trk_shift if locks["gain"][0] else params.gain_acq_shift
        gain = min(max(gain + error * 2.0 ** -shift, -128.0), 127.996)
        shift = params.offset_trk_shift if locks["offset"][0] else params.offset_acq_shift
        offset = min(max(offset - centre * 2.0 ** -shift, -128.0), 127.996)
    return out.reshape(-1)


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


def recover_timing(z, params, hold, exp_phase, lanes, crossings=None):
    """NCO, zero-crossing phase detector, run-length frequency detector and second-order
    loop of the timing unit, one word of lanes samples per cycle, in samples. crossings,
    when given, collects the state, word and phase error of every crossing that moves the
    lock counter."""
    loop = timing_loop(z, params, hold, exp_phase, lanes, crossings)
    try:
        while True:
            next(loop)
    except StopIteration as done:
        return done.value


def timing_loop(z, params, hold, exp_phase, lanes, crossings=None, port=None):
    """The loop of recover_timing as a generator. Without port it never yields. With a port
    of the head frequency unit (head_freq.BeamPort) it yields before every word, so that the
    beams of a head run in step, and takes its shared pull-in, loads, clamp and returns from
    the port."""
    z = z.tolist()
    hold = hold.tolist()
    fd_window = 1 << params.fd_win_shift
    ceiling = (1 << min(max(params.ph_exit_shift, 5), 10)) - 1
    expected = exp_phase * 4.0
    remainder = 0.0
    carry = 0.0
    freq = 0.0
    state = last_state = PULL_IN
    lock_count = 0
    lock_strobe = -1
    exits = []
    entries = []
    fd_sum = 0.0
    fd_used = 0
    off_grid = 0
    clean_history = 0
    fd_strobes = 0
    e_prev = 0.0
    prev_ok = False
    estimate = estimate_prev = 0.0
    origin = None
    count = age = 0
    first_span = min(6, params.favg_shift)
    span = first_span
    hold_prev = False
    crossing_prev = 0.0
    pending = None
    after_short = 0
    same = params.fd_same_direction
    side_prev = [0.0, 0.0]
    side_ok = [False, False]
    block = 1 << params.fd_block_shift if params.fd_block_shift else 0
    block_sum = product_sum = 0j
    block_prev = None
    shot = 0
    corrections = [0.0, 0.0, 0.0]
    increments = [0.0, 0.0, 0.0, 0.0]
    strobes = []
    times = []
    periods = []

    # settle test over the last 2^n updates, made at every quarter of them
    settle_part = (1 << max(params.settle_shift, 2)) // 4
    settle_updates = 0
    settle_origins = [0.0]
    settled = False
    if port is not None:
        port.times = times
    words = (len(z) - 4) // lanes
    for word in range(1, words):
        first = word * lanes
        now_hold = bool(hold[first])
        hold_start = now_hold and not hold_prev
        hold_prev = now_hold

        # head frequency unit between words
        restart = False
        if port is not None:
            port.state, port.freq, port.held = state, freq, now_hold
            yield
            if not now_hold:
                if port.returned:
                    port.returned = False
                    if state == TRACK:
                        exits.append(len(strobes))
                    state = last_state = PULL_IN
                    lock_count = clean_history = fd_strobes = fd_used = off_grid = 0
                    pending, after_short = None, 0
                    fd_sum = 0.0
                    prev_ok = False
                    side_ok = [False, False]
                    block_sum = product_sum = 0j
                    block_prev = None
                    settled = False
                if state == PULL_IN and port.member:
                    freq = port.shared

                    # a new shot of the shared pull-in starts every member's window afresh
                    if block and port.block_shift and (port.shot != shot
                                                       or 1 << port.block_shift != block):
                        shot = port.shot
                        block, block_prev, block_sum = 1 << port.block_shift, None, 0j
                        product_sum = 0j
                        fd_strobes = 0
                elif state == PULL_IN and port.aided:
                    freq = port.head
                    state = ACQUIRE
        period = 4.0 + freq

        # nco
        correction = corrections.pop(0)
        remainder += carry
        carry = 0.0
        strobe = remainder < lanes
        if strobe:
            position = first + remainder
            base = int(position)
            strobes.append(cubic(z, base, position - base))
            times.append(position)
            periods.append(period)
        grid = remainder
        remainder = remainder - lanes + (period if strobe else 0.0) + correction
        if remainder < 0.0:
            carry, remainder = remainder, 0.0

        # phase detector on the word
        qualified = []
        for offset in range(-1, lanes - 1):
            a, b = z[first + offset], z[first + offset + 1]
            if (a >= 0.0) != (b >= 0.0) and abs(a - b) >= params.pd_amp_thr:
                qualified.append(offset + a / (a - b))
                rising = b >= 0.0
        error = None
        if len(qualified) == 1:
            error = qualified[0] - grid - expected
            for _ in range(4):
                if error + period / 2.0 >= 0.0:
                    break
                error += period

        # loop filter
        correction = 0.0
        increment = 0.0
        if error is not None:
            tracking = state == TRACK
            if state != PULL_IN and not now_hold:
                correction = error * 2.0 ** -(params.kp_trk_shift if tracking else params.kp_acq_shift)
                increment = error * 2.0 ** -(params.ki_trk_shift if tracking else params.ki_acq_shift)
                if tracking:
                    passed, top = abs(error) < params.ph_exit_thr, ceiling
                else:
                    passed, top = abs(error) < params.ph_lock_thr, 31
                    if params.settle_en:
                        settle_updates += 1
                        if settle_updates == settle_part:
                            if len(settle_origins) == 5:
                                settle_origins.pop(0)
                            if len(settle_origins) == 4:
                                settled = abs(freq - settle_origins[0]) <= params.settle_thr
                            settle_origins.append(freq)
                            settle_updates = 0
                        # the counter waits one short of entry until the frequency has settled
                        top = 31 if settled else 30
                if crossings is not None:
                    crossings.append((state, word, error))
                lock_count = min(lock_count + 1, top) if passed else max(lock_count - 2, 0)
            elif state == PULL_IN and not now_hold and block and params.fd_phasor_fixed:
                code = round(error * NCO_ONE)
                block_sum += PHASOR_TABLE[((code + (1 << 16)) >> 17) % PHASOR_STEPS]
            elif state == PULL_IN and not now_hold and block:
                block_sum += complex(math.cos(2.0 * math.pi * error / period),
                                     math.sin(2.0 * math.pi * error / period))
            elif state == PULL_IN and not now_hold and (side_ok[rising] if same else prev_ok):
                residual = error - (side_prev[rising] if same else e_prev)
                if residual + period / 2.0 < 0.0:
                    residual += period
                elif residual - period / 2.0 >= 0.0:
                    residual -= period
                if params.fd_short_drop:
                    # a run shorter than the minimum is a false crossing, and it spoils the
                    # residuals of the runs on either side, so all three are dropped
                    short = first + qualified[0] - crossing_prev < (params.min_run - 0.5) * period
                    if pending is not None and not short:
                        outside = abs(pending) >= params.fd_grid_thr
                        fd_sum += 0.0 if outside and params.fd_grid_drop else pending
                        fd_used += 1
                        off_grid += outside
                    pending = None if short or after_short else residual
                    after_short = (2 if same else 1) if short else max(after_short - 1, 0)
                else:
                    fd_sum += residual
                    fd_used += 1
                    off_grid += abs(residual) >= params.fd_grid_thr
            e_prev = error
            crossing_prev = first + qualified[0]
            prev_ok = not now_hold
            side_prev[rising] = error
            side_ok[rising] = not now_hold
        if now_hold:
            prev_ok = False
            side_ok = [False, False]
            pending = None
            block_sum = 0j
            block_prev = None
        corrections.append(max(min(correction, 0.5), -0.5))
        increments.append(increment)
        increment = increments.pop(0)
        if not now_hold:
            freq += increment
            if port is not None and port.aided and state != PULL_IN and increment:
                bounded = min(max(freq, port.low), port.high)
                port.at_edge = bounded != freq
                if port.at_edge:
                    freq = bounded
                    restart = True

        if state == PULL_IN and not now_hold and strobe:
            fd_strobes += 1

            # phasor sums of blocks of strobes, turned from block to block by the drift
            if block and fd_strobes % block == 0:
                if block_prev is not None:
                    product_sum += block_prev.conjugate() * block_sum
                block_prev, block_sum = block_sum, 0j
            if fd_strobes == fd_window:
                nominal = 4.0 if params.fd_phasor_fixed else period
                products, scale = product_sum, nominal / max(block, 1)
                if block:
                    value = math.atan2(product_sum.imag, product_sum.real) / (2.0 * math.pi)
                    value *= scale
                    clean = product_sum != 0
                    product_sum = 0j
                else:
                    value = fd_sum / (2 * fd_window if same else fd_window)
                    clean = (max(1, fd_window >> 4) <= fd_used
                             <= (fd_window >> 2) + (fd_window >> 3) and off_grid <= fd_used // 2)
                # the closing window and three of the four before it clean
                locked = (clean and bin(clean_history).count("1") >= 3
                          and abs(value) < params.fd_lock_thr)
                if port is not None and port.member:
                    port.results.append((value, locked, products, scale))
                else:
                    freq += value
                    if locked:
                        state = ACQUIRE
                clean_history = (clean_history << 1 | int(clean)) & 0xF
                fd_sum = 0.0
                fd_used = fd_strobes = off_grid = 0
        elif state == ACQUIRE and lock_count == 31:
            state = TRACK
            lock_count = ceiling
            entries.append(len(strobes))
        elif state == TRACK and lock_count == 0:
            state = ACQUIRE
            exits.append(len(strobes))
            if port is not None and port.aided:
                freq = port.head
                restart = True
        if state > last_state:
            lock_strobe = len(strobes) if lock_strobe < 0 else lock_strobe
            restart = True
        if restart:
            estimate = estimate_prev = freq
            origin = None
            count = age = 0
            span = first_span
        if state != ACQUIRE or restart:
            settled = False
            settle_updates = 0
            settle_origins = [freq]
        last_state = state

        # coast frequency measured over spans of strobes since the last origin
        if now_hold:
            origin = None
            if hold_start and state != PULL_IN:
                freq = estimate if age == 64 else estimate_prev
        elif strobe:
            if origin is None:
                origin, count = position, 1
            elif count == 1 << span:
                estimate_prev, estimate = estimate, (position - origin) / count - 4.0
                age = -1
                if span < params.favg_shift:
                    span += 1
                    count += 1
                else:
                    origin, count = position, 1
            else:
                count += 1
            age = min(age + 1, 64)
        freq = max(min(freq, 0.25), -0.25)
    if port is not None:
        port.state, port.freq, port.held = state, freq, False
    return (np.array(strobes), np.array(times), np.array(periods), lock_strobe, exits, entries)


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


def reference_windows(reference, delay, taps):
    """Row t holds r[t - delay + (taps - 1) / 2 - m] for m = 0 to taps - 1, zero outside."""
    pad = taps + abs(delay)
    padded = np.concatenate((np.zeros(pad), reference, np.zeros(pad)))
    rows = np.lib.stride_tricks.sliding_window_view(padded, taps)[:, ::-1]
    first = pad - delay + (taps - 1) // 2 - (taps - 1)
    return rows[first:first + reference.size]


def detect(samples, params, hold, neighbours=(), crosstalk=None, errors=None):
    """Register-exchange Viterbi with Hagenauer reliabilities, decision at fixed depth, and
    an LMS post-equalizer driven by tentative decisions at lms_depth.

    Each neighbour is a pair of its reference at the strobes and its own hold. The canceller
    subtracts their filtered windows after the post-equalizer and adapts from the same error.
    crosstalk, the crosstalk alone at the strobes, only feeds the residual of the result.
    errors, when given, collects the LMS error of every strobe in order."""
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

    # canceller state
    subtract = params.xtc_subtract and bool(neighbours)
    # the post-equalizer delays its own sample by its centre tap, and the references with it
    windows = [reference_windows(np.asarray(reference, dtype=float), centre + int(skew),
                                 params.xtc_taps)
               for (reference, _), skew in zip(neighbours, params.xtc_skew)]
    frozen = [np.asarray(freeze, dtype=bool) for _, freeze in neighbours]
    coef = [np.zeros(params.xtc_taps) for _ in neighbours]
    leak_history = np.zeros(params.lms_taps)
    residual = np.zeros(samples.size) if crosstalk is not None else None

    for k, value in enumerate(samples):
        history = np.roll(history, 1)
        history[0] = value
        y = float(lms @ history)
        cancel = sum(float(c @ w[k]) for c, w in zip(coef, windows)) if subtract else 0.0
        y -= cancel
        pending.append((history.copy(), y))
        if residual is not None:
            leak_history = np.roll(leak_history, 1)
            leak_history[0] = crosstalk[k]
            residual[k] = float(lms @ leak_history) - cancel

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
            if errors is not None:
                errors.append(error)
            if not hold[k - params.lms_depth]:
                lms -= params.lms_mu * error * old_history + params.lms_leak * lms

                # the canceller taps enter z with a minus sign, so their step adds e r
                strobe = k - params.lms_depth
                for c, w, freeze in zip(coef, windows, frozen):
                    if subtract and not freeze[strobe]:
                        c += params.xtc_mu * error * w[strobe] - params.xtc_leak * c
        if len(pending) > params.lms_depth + 1:
            pending.pop(0)

        if k >= depth:
            out_bits[k - depth] = (paths[best] >> depth) & 1
            out_rel[k - depth] = min(reliability[best][depth], 1e9)
    if crosstalk is not None or neighbours:
        return out_bits, out_rel, lms, coef, residual
    return out_bits, out_rel, lms


# top

def defect_hold(case, params):
    hold = np.zeros(case.samples.size, dtype=bool)
    if params.use_defect_hold:
        times = np.arange(case.samples.size)
        for item in case.defects:
            start = case.bit_time(item["start"]) - 16 * case.samples_per_bit
            end = case.bit_time(item["start"] + item["length"]) + 16 * case.samples_per_bit
            hold |= (times >= start) & (times < end)
    return hold


def interpolate(z, times):
    """Cubic interpolation of z at the strobe positions, zero where the span runs out."""
    base = np.floor(times).astype(int)
    mu = times - base
    inside = (base >= 1) & (base + 2 < z.size)
    base = np.where(inside, base, 1)
    value = cubic(np.asarray(z), base, mu)
    return np.where(inside, value, 0.0)


def front(case, params, coef, gains=None):
    hold = defect_hold(case, params)
    osr = case.params.osr
    raw = agc(case.samples, params, hold, osr, gains)
    return preequalize(raw, coef, osr), hold[::osr // 4]


def receive(case, params, neighbours=None, timing=None, errors=None, recovered=None):
    """One beam. neighbours, when given, holds the cases of the beams on the left and right
    track (None where the track is read by no beam), which feed the crosstalk canceller.
    timing, a case of the same track, lends its strobe instants instead of this beam's own
    timing loop, to study the detector apart from the timing loop. recovered, the result of
    this beam's own loop run elsewhere (as head_freq.run_head runs the beams of a head in
    step), replaces the loop run here."""
    osr = case.params.osr
    if params.exp_phase is None:
        params = replace(params, exp_phase=0.0 if len(params.target) % 2 == 0 else 0.5)
    coef = np.asarray(params.preeq_coef if params.preeq_coef is not None
                      else design_preeq(case.params, params))

    gains = np.zeros(case.samples.size // 2)
    z, hold_z = front(case, params, coef, gains)
    hold_z = hold_z[:z.size]
    lanes = 2 if osr == 4 else 1
    if recovered is not None:
        strobes, times, periods, lock, exits, entries = recovered
    elif timing is None:
        strobes, times, periods, lock, exits, entries = recover_timing(z, params, hold_z,
                                                                       params.exp_phase, lanes)
    else:
        lent, _ = front(timing, params, coef)
        _, times, periods, lock, exits, entries = recover_timing(lent, params, hold_z,
                                                                 params.exp_phase, lanes)
        strobes = interpolate(z, times)
    hold_strobes = hold_z[np.minimum(times.astype(int), hold_z.size - 1)]
    hold_strobes[:params.lms_settle] = True

    # the neighbours' pre-equalized signals at this beam's strobe instants
    references = []
    skews = []
    for other, skew in zip(neighbours or (), params.xtc_skew):
        if other is None:
            continue
        # every beam of the head loads the same bank, so the references share this beam's delay
        other_z, other_hold = front(other, params, coef)
        position = np.minimum(times.astype(int), other_hold.size - 1)
        references.append((interpolate(other_z, times), other_hold[position]))
        skews.append(skew)
    if references:
        params = replace(params, xtc_skew=tuple(skews))

    crosstalk = None
    if case.crosstalk:
        leak = sum(case.crosstalk.values()) * np.repeat(gains, 2)
        crosstalk = interpolate(preequalize(leak, coef, osr), times)

    found = detect(strobes, params, hold_strobes, references, crosstalk, errors)
    bits, rel, lms = found[:3]
    xtc_coef, residual = found[3:] if len(found) > 3 else (None, None)
    usable = max(strobes.size - params.path_depth, 0)
    return ReceiverResult(bits=bits[:usable], reliability=rel[:usable], samples=strobes,
                          strobe_times=times, period=periods, lock_strobe=lock, track_exits=exits,
                          track_entries=entries,
                          preeq_coef=coef, lms_coef=lms, xtc_coef=xtc_coef, residual=residual)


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


def count_errors(sent, detected, skip, chunk=128, search=16, reach=2048):
    """Errors after skip against one alignment found once. A slip of either side moves the
    alignment by the bits gained or lost, which count as errors together with the wrong
    bits around it."""
    found = align(sent, detected, skip)
    if found is None:
        return 0, 0, 0
    offset = found[0]
    errors = total = slips = 0
    position = skip
    last = 0
    while position + chunk <= detected.size and 0 <= position + offset <= sent.size - chunk:
        got = detected[position:position + chunk]
        count = int(np.count_nonzero(sent[position + offset:position + offset + chunk] != got))
        if count > chunk // 8:
            # a framer realignment can move the stream by up to a frame
            shift = (refind(sent, detected, position, offset, chunk, search)
                     or refind(sent, detected, position, offset, chunk, reach))
            if shift:
                # the slip can sit late in the chunk before, so both are split again
                start = max(position - chunk, skip)
                end = position + chunk
                errors -= last if start < position else 0
                span = detected[start:end]
                old = sent[start + offset:end + offset] != span
                new = sent[start + offset + shift:end + offset + shift] != span
                before = np.concatenate(([0], np.cumsum(old)))
                after = np.concatenate((np.cumsum(new[::-1])[::-1], [0]))
                count = int((before + after).min()) + abs(shift)
                offset += shift
                slips += 1
        errors += count
        total += chunk
        last = count
        position += chunk
    return errors, total, slips


def refind(sent, detected, position, offset, chunk, search):
    """Shift of the alignment that fits the next two chunks clearly better, or 0."""
    length = 2 * chunk
    start = position + chunk // 2
    if start + length > detected.size:
        return 0
    got = detected[start:start + length]
    scores = {}
    for shift in range(-search, search + 1):
        lo = start + offset + shift
        if 0 <= lo and lo + length <= sent.size:
            scores[shift] = int(np.count_nonzero(sent[lo:lo + length] != got))
    if not scores:
        return 0
    best = min(scores, key=lambda shift: (scores[shift], abs(shift)))
    if best and scores[best] <= length // 16 and scores[best] < scores.get(0, length) // 2:
        return best
    return 0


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
