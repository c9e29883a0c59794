import numpy as np

import float_rx
from bittrue.beam import Beam


def preeq_writes(params, first_cycle, beam=0, cutoff=8):
    coef = float_rx.design_preeq(params, float_rx.ReceiverParams())
    window = 0x1000 * (beam + 1)
    writes = {}
    for k, value in enumerate(coef):
        writes[first_cycle + k] = [(window + 0x100 + 4 * k, int(round(value * 256)) & 0x3FF)]
    writes[first_cycle + len(coef) + 1] = [(window + 0x014, cutoff << 8 | 1)]
    return writes


def idle_writes(settings, first_cycle, ctrl=0x100):
    """Writes of RW-I settings between a CTRL write that holds the beams idle and one that
    enables them."""
    writes = {first_cycle: [(0x008, ctrl & ~0xF00)]}
    for k, item in enumerate(settings):
        writes[first_cycle + 1 + k] = [item]
    writes[first_cycle + 1 + len(settings)] = [(0x008, ctrl)]
    return writes


def run(case, writes, probe=None, registers=None):
    """Closes the gain and offset loops of the beam model through a plain VGA and ADC.
    Returns the ADC trace rows and the accepted beats."""
    beam = Beam(registers)
    gain, offset = 128, 0
    rows = []
    beats = []
    for t, pair in enumerate(case.samples.reshape(-1, 2)):
        scale = 10 ** ((gain - 128) * 26 / 256 / 20)
        signed_offset = offset - 256 if offset > 127 else offset
        adc = [int(np.clip(np.round(v * scale + 0.5 * signed_offset), -128, 127)) for v in pair]
        result = beam.step((adc[0] & 255, adc[1] & 255), writes=writes.get(t, ()))
        rows.append((t, adc[0], adc[1], result.gain_code, result.offset_code,
                     result.cutoff_code, result.defect))
        gain, offset = result.gain_code, result.offset_code
        if result.accepted is not None:
            beats.append(result.accepted)
        if probe is not None:
            probe(t, beam)
    return rows, beats, beam


def stream_bits(beats):
    return np.array([(beat.data >> i) & 1 for beat in beats for i in range(16)])


def errors_against(sent, received, length=1000):
    """Fewest bit errors of the last received bits over every alignment."""
    tail = received[-length:]
    best = None
    for offset in range(sent.size - tail.size + 1):
        errors = int(np.count_nonzero(sent[offset:offset + tail.size] != tail))
        best = errors if best is None else min(best, errors)
    return best
