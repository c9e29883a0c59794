import numpy as np

from bittrue import framer as f

PATTERN = 0xFF1C7C3C
MARK = [(PATTERN >> (31 - i)) & 1 for i in range(32)]


def stream(layout, seed=0):
    """layout: list of ('mark',) or ('data', n); random data never repeats the mark here
    because it is checked below."""
    rng = np.random.default_rng(seed)
    bits = []
    starts = []
    for item in layout:
        if item[0] == "mark":
            starts.append(len(bits))
            bits += MARK
        else:
            bits += rng.integers(0, 2, item[1]).tolist()
    return bits, starts


def beats_of(bits, cfg, defects=None, flush_at=None, search_from=0):
    defects = defects or [0] * len(bits)
    cycles = [(1, b, 5 if b == 0 else -5, 0, d, 0) for b, d in zip(bits, defects)]
    if flush_at is not None:
        cycles[flush_at] = (0, 0, 0, 0, 0, 1)
    cycles += [(0, 0, 0, 0, 0, 0)] * 80
    search = [int(t >= search_from) for t in range(len(cycles))]
    return f.run_cycles(cycles, cfg, search)


def test_first_frame_and_beat_timing():
    cfg = f.FrameCfg(frame_beats=32)
    bits, starts = stream([("data", 300), ("mark",), ("data", 480), ("mark",), ("data", 600)])
    beats, events = beats_of(bits, cfg)
    assert beats[0].bits == bits[300:316]
    assert beats[0].user == 1 and beats[0].last == 0
    assert beats[0].llrs == [5 if b == 0 else -5 for b in bits[300:316]]

    # bit 315 on bit_i in cycle 315, packed at the step of bit 362 (cycle 366), out 2 later
    assert beats[0].cycle == 315 + 47 + 4 + 2
    assert beats[31].last == 1 and beats[31].user == 0
    assert beats[32].user == 1 and beats[32].bits == bits[812:828]
    found = [c for c, e in events if e.sync_found]
    assert len(found) == 2


def test_early_and_late_slips():
    cfg = f.FrameCfg(frame_beats=32, window=7)
    bits, _ = stream([("data", 100), ("mark",), ("data", 480 - 5), ("mark",),
                      ("data", 480 + 7), ("mark",), ("data", 700)], seed=1)
    beats, events = beats_of(bits, cfg)

    # early by 5: last beat of frame 0 ends with 5 erased fill positions
    last = beats[31]
    assert last.last == 1 and last.user & 8 == 0
    assert last.erasures == [0] * 11 + [1] * 5
    assert last.bits[11:] == [0] * 5 and last.llrs[11:] == [0] * 5
    assert beats[32].user == 1 | 2 and beats[32].bits == bits[607:623]

    # late by 7: frame 1 keeps 512 bits, the next 7 are dropped
    assert beats[63].last == 1
    assert beats[64].user == 1 | 2 and beats[64].bits == bits[607 + 519:607 + 535]
    dropped = [e.dropped_bits for _, e in events if e.dropped_bits]
    assert dropped == [7]
    slips = [e.slip for _, e in events if e.slip]
    assert slips == [1, 1]


def test_flywheel_loss_and_realign():
    cfg = f.FrameCfg(frame_beats=32, loss_limit=2)
    bits, _ = stream([("data", 50), ("mark",), ("data", 480 + 512 * 3 + 160), ("mark",),
                      ("data", 600)], seed=2)
    beats, events = beats_of(bits, cfg)
    frames = [i for i, b in enumerate(beats) if b.user & 1]
    # the flywheel frame of the first miss is not flagged, those from the loss on are
    assert [beats[i].user for i in frames[:4]] == [1, 1, 1 | 4, 1 | 4]
    lost = [c for c, e in events if e.sync_lost]
    assert len(lost) == 1

    # the flywheel frame after the loss is cut at the realignment 160 bits in
    assert beats[frames[4]].user == 1 | 4
    realigned = frames[5]
    assert beats[realigned].user == 1 | 2
    cut = beats[realigned - 1]
    assert cut.last == 1 and cut.user == 4 | 8
    assert realigned - frames[4] == 10
    assert all(b2.cycle - b1.cycle >= 8 for b1, b2 in zip(beats, beats[1:]))


def test_defect_excuses_miss():
    cfg = f.FrameCfg(frame_beats=32, loss_limit=1)
    bits, starts = stream([("data", 50), ("mark",), ("data", 480), ("mark",), ("data", 480),
                           ("mark",), ("data", 300)], seed=3)
    defects = [0] * len(bits)

    # the second mark is damaged and a defect starts inside it
    for i in range(starts[1] + 10, starts[1] + 20):
        bits[i] ^= 1
        defects[i] = 1
    _, events = beats_of(bits, cfg, defects)
    assert sum(e.sync_missed for _, e in events) == 1
    assert sum(e.sync_lost for _, e in events) == 0

    # without the defect flag the same miss counts and loses sync at limit 1
    _, events = beats_of(bits, cfg)
    assert sum(e.sync_lost for _, e in events) == 1


def test_flush_closes_frame():
    cfg = f.FrameCfg(frame_beats=32)
    bits, _ = stream([("data", 20), ("mark",), ("data", 600)], seed=4)

    # the clear follows bit 149 through the pipeline and acts in cycle 154; bit 149 packed
    # bit 102, so the frame from bit 20 holds five full beats and three bits
    beats, events = beats_of(bits, cfg, flush_at=150)
    assert len(beats) == 6
    closing = beats[-1]
    assert closing.last == 1 and closing.user == 8
    assert closing.bits[:3] == bits[100:103]
    assert closing.erasures == [0] * 3 + [1] * 13

    # bit 99 is packed at the step of bit 146 (cycle 150), the closing beat waits 8 cycles
    assert beats[4].cycle == 152
    assert closing.cycle == 160


def sparse(ones, length):
    bits = [0] * length
    for i in ones:
        bits[i] = 1
    return bits


# an 8-bit mark that compares only its first and last bit, so that over zero data the
# mismatch count of every step is set by hand
SPARSE = dict(sync_pattern=0xFF, sync_mask=0x81, sync_len=8, frame_beats=32)


def frame_starts(beats):
    return [(i, b.user) for i, b in enumerate(beats) if b.user & 1]


def test_window_prefers_fewest_errors():
    cfg = f.FrameCfg(err_tol=1, window=1, **SPARSE)

    # bit 100 alone locks with one error (frame start 93), then in the window around step 612
    # step 611 (d = -1) has one error, 612 two and 613 (d = +1) none
    bits = sparse([100, 604, 606, 613], 1300)
    beats, events = beats_of(bits, cfg)
    assert frame_starts(beats)[:2] == [(0, 1), (32, 1 | 2)]
    assert beats[0].bits[7] == 1
    assert beats[32].bits == [1, 0, 0, 0, 0, 0, 0, 1] + [0] * 8
    assert beats[31].last == 1 and beats[31].erasures == [0] * 16
    assert [e.dropped_bits for _, e in events if e.slip] == [1]


def test_window_ties_to_centre_then_earlier():
    cfg = f.FrameCfg(err_tol=0, window=1, **SPARSE)

    # steps 618 and 620 match without error, and 619 too once bits 612 and 619 are set
    bits = sparse([100, 107, 611, 613, 618, 620], 1300)
    beats, events = beats_of(bits, cfg)
    assert [e.dropped_bits for _, e in events if e.slip] == [0]
    assert beats[31].erasures == [0] * 15 + [1]
    assert beats[32].user == 1 | 2 and beats[32].bits[:3] == [1, 0, 1]

    bits = sparse([100, 107, 611, 612, 613, 618, 619, 620], 1300)
    beats, events = beats_of(bits, cfg)
    assert not any(e.slip for _, e in events)
    assert beats[32].user == 1 and beats[32].bits[:3] == [1, 1, 0]


def test_search_takes_best_of_window():
    cfg = f.FrameCfg(err_tol=1, window=4, **SPARSE)

    # bit 100 alone matches with one error, bits 100 and 107 without, four steps later
    bits = sparse([100, 107], 700)
    beats, events = beats_of(bits, cfg)
    assert beats[0].user == 1 and beats[0].bits[:8] == [1, 0, 0, 0, 0, 0, 0, 1]
    found = [c for c, e in events if e.sync_found]

    # step 108 closes the window (bit 108 on bit_i in cycle 108, step in cycle 112)
    assert found[0] == 112 + 1


def test_search_waits_for_enable():
    cfg = f.FrameCfg(frame_beats=32)
    bits, starts = stream([("data", 100), ("mark",), ("data", 480), ("mark",), ("data", 400)],
                          seed=6)
    # the first mark ends on bit_i in cycle 131 and is stepped in cycle 135, which sees the
    # registered enable of cycle 134
    beats, events = beats_of(bits, cfg, search_from=135)
    assert beats[0].user == 1 and beats[2].bits == bits[starts[1] + 32:starts[1] + 48]
    assert len([c for c, e in events if e.sync_found]) == 1

    beats, events = beats_of(bits, cfg, search_from=134)
    assert beats[0].user == 1 and beats[2].bits == bits[starts[0] + 32:starts[0] + 48]
    assert len([c for c, e in events if e.sync_found]) == 2


def test_open_span_outlives_the_enable():
    cfg = f.FrameCfg(frame_beats=32, window=4)
    framer = f.Framer(cfg)
    bits, starts = stream([("data", 60), ("mark",), ("data", 400)], seed=7)
    for index, bit in enumerate(bits):
        # enabled only for the step of the mark's last bit, which opens the span
        framer.step(bit, 0, 0, 0, cycle=index, search_en=int(index == starts[0] + 31))
    assert framer.state == f.LOCKED
    assert list(framer.starts) == [starts[0]]
