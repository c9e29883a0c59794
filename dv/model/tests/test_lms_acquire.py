import math

import numpy as np
import pytest

import afe_loop as closed_loop
import channel
from bittrue.beam import Beam
from bittrue.regs import RegisterFile

SYNC = closed_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1)
SYNC_8X = {**closed_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1, ctrl=0x101),
           10: [(0x1014, 8 << 8 | 1)]}


def pole_weight(code):
    return 1.0 - math.exp(-2.0 * math.pi * 75.0e6 * 2.0 ** (code / 4.0) / 1.2e9)


def run_with_afe(samples, writes, latency, probe, registers=None):
    """Beam model behind a VGA, offset DAC and one-pole anti-alias filter whose codes take
    effect latency cycles after the beam sets them."""
    beam = Beam(registers)
    codes = [(128, 0, 8)] * latency
    filtered = 0.0
    beats = []
    for t, pair in enumerate(samples.reshape(-1, 2)):
        gain, offset, cutoff = codes[-1]
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        level = 0.5 * (offset - 256 if offset > 127 else offset)
        weight = pole_weight(cutoff)
        adc = []
        for value in pair:
            filtered += weight * (scale * value + level - filtered)
            rounded = int(filtered + 0.5) if filtered >= 0 else int(filtered - 0.5)
            adc.append(min(max(rounded, -128), 127) & 255)
        result = beam.step(tuple(adc), writes=writes.get(t, ()))
        codes = [(result.gain_code, result.offset_code, result.cutoff_code)] + codes[:-1]
        if result.accepted is not None:
            beats.append(result.accepted)
        probe(beam, result)
    return beats


def frames_of(beats):
    frames, current = [], []
    for beat in beats:
        current.append(beat)
        if beat.last:
            frames.append(closed_loop.stream_bits(current))
            current = []
    return frames


def placement(sent, frame):
    """Start of the best match of a received frame in the sent bits, and its errors there."""
    windows = np.lib.stride_tricks.sliding_window_view(sent, frame.size)
    errors = np.count_nonzero(windows != frame, axis=1)
    start = int(np.argmin(errors))
    return start, int(errors[start])


# beam enabled on a track at 10 % of its amplitude (A) or on the noise alone (B); the track
# comes back at full amplitude at bit `back`
CASES = [
    pytest.param("A", 4, 1, 673, 0.0045, 22, id="weak_4x"),
    pytest.param("B", 4, 3, 2383, -0.0125, 18, id="noise_4x"),
    pytest.param("A", 8, 4, 533, -0.0200, 11, id="weak_8x", marks=pytest.mark.long),
    pytest.param("B", 8, 5, 1335, -0.0167, 24, id="noise_8x", marks=pytest.mark.long),
]


@pytest.mark.parametrize("kind, osr, seed, back, offset, latency", CASES)
def test_lms_waits_for_lock_and_the_track_is_read(kind, osr, seed, back, offset, latency):
    depth = 0.1 if kind == "A" else 0.0
    params = channel.ChannelParams(
        bits=back + 3600, seed=seed, snr_db=26, osr=osr, frame_len=1024, freq_offset=offset,
        defects=[{"type": "dropout", "start": -200, "length": back + 200, "depth": depth,
                  "onset": 16}])
    case = channel.synthesize(params)
    init = [0x4000 if i == 5 else 0 for i in range(11)]
    first = {}

    def probe(beam, result):
        status = result.status
        if status["gain_lock"] and status["offset_lock"] and status["phase_lock"]:
            first.setdefault("lock", beam.cycle)
        if beam.posteq.coefficients() != init:
            first.setdefault("move", beam.cycle)

    beats = run_with_afe(case.samples, SYNC if osr == 4 else SYNC_8X, latency, probe)

    # no coefficient leaves its initial value before every loop has locked
    assert "lock" in first
    assert first.get("move", math.inf) > first["lock"], first

    frames = frames_of(beats)
    assert frames, "no frame"
    placed = [placement(case.bits, frame) for frame in frames]
    assert all(errors == 0 for _, errors in placed), placed
    assert placed[0][0] - back <= 3000, placed


@pytest.mark.long
def test_frames_stay_on_the_grid_after_a_mode_change():
    # a beam of nrc_rdc4 reads a clean 4x track, and 8x is swapped in with a bank designed for
    # the 8x track that follows; the first frame of the new mode must match its own bits
    first = channel.ChannelParams(bits=3000, seed=11, snr_db=None, osr=4, frame_len=1024,
                                  freq_offset=0.0016272928667200488)
    second = channel.ChannelParams(bits=6000, seed=788, snr_db=None, osr=8, frame_len=1024,
                                   freq_offset=0.0016272928667200488)
    old, new = channel.synthesize(first), channel.synthesize(second)
    switch = old.samples.size // 2 - 40
    writes = {**SYNC, switch: [(0x008, 0x101)]}
    writes.update(closed_loop.preeq_writes(second, switch + 1))
    beats = run_with_afe(np.concatenate([old.samples, new.samples]), writes, 23,
                         lambda beam, result: None, RegisterFile(0, 4))

    # the frame cut by the flush is shorter, and every full frame after it is one of the 8x part
    frames = frames_of(beats)
    cut = next(k for k, frame in enumerate(frames) if frame.size < 1024)
    placed = [placement(new.bits, frame) for frame in frames[cut + 1:]]
    assert placed, "no frame after the mode change"
    assert all(errors == 0 for _, errors in placed), placed
    assert all((start - placed[0][0]) % 1024 == 0 for start, _ in placed), placed
