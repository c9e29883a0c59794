import pytest

import channel
import afe_loop as closed_loop

SYNC = closed_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1)


def test_lms_stays_bounded_on_clean_channel():
    params = channel.ChannelParams(bits=10000, seed=12, snr_db=26, frame_len=512)
    case = channel.synthesize(params)

    # register defaults except the phase detector threshold, so that timing locks
    writes = {**SYNC, 4: [(0x040, 0x0004_0003)]}
    writes.update(closed_loop.preeq_writes(params, 4))
    _, beats, beam = closed_loop.run(case, writes)
    coefficients = beam.posteq.coefficients()
    assert all(abs(c) < 0x7000 for c in coefficients), coefficients
    errors = closed_loop.errors_against(case.bits, closed_loop.stream_bits(beats))
    assert errors == 0


def test_timing_pulls_in_with_default_registers():
    params = channel.ChannelParams(bits=10000, seed=13, snr_db=26, frame_len=512,
                                   freq_offset=0.01)
    case = channel.synthesize(params)

    # register defaults with adaptation off, so that only the timing loop is judged
    writes = {**SYNC, 4: [(0x064, 0)]}
    writes.update(closed_loop.preeq_writes(params, 4))
    _, beats, beam = closed_loop.run(case, writes)

    # a 1% faster channel needs a period of 4 / 1.01 samples
    expected = (4 / 1.01 - 4) * (1 << 21)
    freq = beam.timing.status()["freq"]
    assert abs(freq - expected) < 0.1 * abs(expected), freq
    errors = closed_loop.errors_against(case.bits, closed_loop.stream_bits(beats))
    assert errors == 0


@pytest.mark.long
def test_8x_after_mode_swap():
    params = channel.ChannelParams(bits=6000, seed=17, snr_db=26, osr=8, frame_len=512,
                                   freq_offset=0.01)
    case = channel.synthesize(params)

    # 8x requested before the swap that loads the 33 taps; no centre or drift test, so that
    # no false defect interferes
    writes = {**closed_loop.idle_writes([(0x0C0, 0xF000FFF0)], 1, ctrl=0x101),
              4: [(0x030, 0x0020_0823)]}
    writes.update(closed_loop.preeq_writes(params, 10))
    _, beats, beam = closed_loop.run(case, writes)
    assert beam.preeq.mode == 1
    expected = (4 / 1.01 - 4) * (1 << 21)
    assert abs(beam.timing.status()["freq"] - expected) < 0.05 * abs(expected)
    errors = closed_loop.errors_against(case.bits, closed_loop.stream_bits(beats))
    assert errors == 0


@pytest.mark.long
def test_dropout_recovery_without_slip():
    import numpy as np

    start, length = 4000, 1000
    params = channel.ChannelParams(bits=9000, seed=19, snr_db=22, frame_len=512,
                                   freq_offset=0.01, defects=[
                                       {"type": "dropout", "start": start, "length": length,
                                        "depth": 0.1, "onset": 16}])
    case = channel.synthesize(params)
    writes = {**SYNC, 4: [(0x030, 0x0020_0823)]}
    writes.update(closed_loop.preeq_writes(params, 10))
    flagged = []
    _, beats, _ = closed_loop.run(case, writes,
                                  lambda t, beam: flagged.append(t) if beam.fe.defect else None)
    assert flagged and flagged[0] >= case.bit_cycle(start)
    assert all(beat.user & 2 == 0 for beat in beats)

    # no error outside the dropout, widened by the detection guard and 100 recovery bits
    received = closed_loop.stream_bits(beats)
    head = received[:1500]
    first = min(case.syncs[:8], key=lambda s: int((case.bits[s:s + 1500] != head).sum()))
    count = min(received.size, case.bits.size - first)
    wrong = np.flatnonzero(case.bits[first:first + count] != received[:count]) + first
    assert all(start - 64 <= bit < start + length + 100 for bit in wrong)
