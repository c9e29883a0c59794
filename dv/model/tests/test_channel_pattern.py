import numpy as np
import pytest

import channel


# PRBS7 of x^7 + x^6 + 1 as the recurrence p[m] = p[m-7] ^ p[m-6], with the seed 0x7E read
# out as the seven bits before p[1]
def reference_generator(count):
    history = [1, 1, 1, 1, 1, 1, 0]
    while len(history) < count + 6:
        history.append(history[-7] ^ history[-6])
    return history[6:6 + count]


def reference_frame(frame_len, sync, run):
    data = [reference_generator(frame_len)[j // run] for j in range(frame_len - len(sync))]
    return [int(c) for c in sync] + data


def test_generator_start_and_period():
    bits = reference_generator(300)
    assert "".join(map(str, bits[:28])) == "0000001000001100001010001111"
    assert bits[127:254] == bits[:127]
    assert sum(bits[:127]) == 64
    assert list(channel.prbs7(300)) == bits


@pytest.mark.parametrize("min_run, frame_len", [(3, 512), (2, 512), (3, 1024), (2, 656)])
def test_frames_carry_the_pattern(min_run, frame_len):
    params = channel.ChannelParams(bits=12000, seed=7, min_run=min_run, frame_len=frame_len,
                                   snr_db=None, test_pattern=True)
    case = channel.synthesize(params)
    expected = reference_frame(frame_len, params.sync_pattern, min_run)
    assert case.syncs.size >= 10
    assert np.all(np.diff(case.syncs) == frame_len)
    for start in case.syncs:
        stop = min(start + frame_len, case.bits.size)
        assert case.bits[start:stop].tolist() == expected[:stop - start]


def test_lead_in_keeps_the_run_limits():
    params = channel.ChannelParams(bits=6000, seed=8, frame_len=512, first_sync=400,
                                   snr_db=None, test_pattern=True)
    case = channel.synthesize(params)
    assert case.syncs[0] == 400
    runs = channel.run_lengths(case.bits)
    assert runs[1:-1].min() >= 3


def test_flips_are_placed_and_counted():
    flips = [[1, 40, 3], [1, 45, 3], [3, 300, 6], [4, 511, 1]]
    params = channel.ChannelParams(bits=6000, seed=9, frame_len=512, first_sync=300,
                                   snr_db=None, test_pattern=True, pattern_flips=flips)
    case = channel.synthesize(params)
    expected = np.array(reference_frame(512, params.sync_pattern, 3), dtype=np.int8)
    wrong = set()
    for frame, start in enumerate(case.syncs):
        if start + 512 > case.bits.size:
            continue
        for bit in np.flatnonzero(case.bits[start:start + 512] != expected):
            wrong.add((frame, int(bit)))
    placed = {(frame, bit + i) for frame, bit, length in flips for i in range(length)}
    assert wrong == placed


def test_flips_need_the_pattern():
    params = channel.ChannelParams(bits=3000, seed=1, snr_db=None, pattern_flips=[[0, 40, 3]])
    with pytest.raises(ValueError):
        channel.synthesize(params)


def test_pattern_needs_run_two_or_three():
    params = channel.ChannelParams(bits=3000, seed=1, snr_db=None, min_run=4, max_run=10,
                                   sync_pattern="1111000000001111", test_pattern=True)
    with pytest.raises(ValueError):
        channel.synthesize(params)
