from dataclasses import dataclass

from bittrue import outbuf


@dataclass
class InBeat:
    data: int
    user: int
    last: int


def frames(count, beats, spacing=8, first=0):
    """Input beats every spacing cycles; data is the running beat number."""
    schedule = {}
    number = 0
    for frame in range(count):
        for beat in range(beats):
            user = 1 if beat == 0 else 0
            schedule[first + number * spacing] = InBeat(number, user, int(beat == beats - 1))
            number += 1
    return schedule


def test_order_and_first_beat_latency():
    schedule = frames(2, 4)
    accepted, buffer = outbuf.run(schedule, [1] * 200, 200)
    assert [b.data for b in accepted] == list(range(8))
    assert [b.last for b in accepted] == [0, 0, 0, 1] * 2

    # written in cycle 0, read in cycle 1, returned in cycle 2, on the stream from cycle 3
    assert accepted[0].cycle == 3
    assert buffer.level == 0


def test_overflow_in_mid_frame():
    # 128-beat frames with tready low: 256 in the RAM and 2 in the output register
    schedule = frames(4, 128)
    ready = [0] * 4000 + [1] * 4000
    accepted, buffer = outbuf.run(schedule, ready, 8000)
    assert buffer.lost_beats == 512 - 258
    assert buffer.overflows >= 1

    kept = [b.data for b in accepted]
    assert kept == list(range(258))
    cut = accepted[257]
    assert cut.last == 1 and cut.user & 8
    assert all(b.user & 16 == 0 for b in accepted)


def test_overflow_flag_on_next_frame_written():
    schedule = frames(4, 128)
    # drain from cycle 2100 on: frame 2 is cut at beat 2, frame 3 starts in cycle 3072
    ready = [0] * 2100 + [1] * 6000
    accepted, buffer = outbuf.run(schedule, ready, 8000)
    data = [b.data for b in accepted]
    assert data[:258] == list(range(258))
    assert accepted[257].last == 1 and accepted[257].user == 8
    assert data[258] == 384 and accepted[258].user == 1 | 16
    assert data[258:] == list(range(384, 512))


def test_frame_start_drop_leaves_previous_frame_intact():
    # two-beat frames: the beat that finds the RAM full is a frame start
    schedule = frames(200, 2)
    ready = [0] * 2200 + [1] * 3000
    accepted, buffer = outbuf.run(schedule, ready, 5200)
    assert accepted[257].data == 257 and accepted[257].last == 1 and accepted[257].user == 0
    assert accepted[258].user & 16
