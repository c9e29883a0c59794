from collections import deque
from dataclasses import dataclass

DEPTH = 256
OUTPUT_ENTRIES = 2


@dataclass
class StreamBeat:
    data: int
    user: int
    last: int
    cycle: int = -1


class Outbuf:
    """Cycle model of the output buffer. step() takes the beat of this cycle (or None) and
    tready, and returns the accepted beat of this cycle (or None) and this cycle's status
    pulses."""

    def __init__(self):
        self.ram = deque()
        self.in_flight = None
        self.output = deque()
        self.discard = False
        self.cycle_count = 0
        self.overflows = 0
        self.lost_beats = 0
        self.pulses = {"overflow": 0, "lost_beat": 0}

    @property
    def level(self):
        return len(self.ram) + (self.in_flight is not None) + len(self.output)

    def step(self, beat, tready):
        t = self.cycle_count
        tvalid = bool(self.output)
        accepted = None
        handshake = tvalid and tready
        if handshake:
            accepted = self.output[0]
            accepted = StreamBeat(accepted.data, accepted.user, accepted.last, t)

        # write side, priority over the read
        overflow = lost = 0
        write = False
        if beat is not None:
            full = len(self.ram) >= DEPTH
            frame_start = beat.user & 1
            if self.discard:
                if frame_start and not full:
                    self.ram.append([beat.data, beat.user | 16, beat.last])
                    self.discard = False
                    write = True
                else:
                    lost = 1
                    overflow = int(full)
            elif full:
                overflow = lost = 1
                self.discard = True
                if not frame_start:
                    self.ram[-1][1] |= 8
                    self.ram[-1][2] = 1
            else:
                self.ram.append([beat.data, beat.user, beat.last])
                write = True

        # read issued only when the output register has room for the returning word;
        # reading chosen: the word is on the stream two cycles after its read
        read = None
        owned = len(self.output) + (self.in_flight is not None) - int(handshake)
        ram_before = len(self.ram) - int(write)
        if not write and ram_before > 0 and owned < OUTPUT_ENTRIES:
            entry = self.ram.popleft()
            read = StreamBeat(entry[0], entry[1], entry[2])

        if handshake:
            self.output.popleft()
        if self.in_flight is not None:
            self.output.append(self.in_flight)
        self.in_flight = read
        self.overflows += overflow
        self.lost_beats += lost
        self.cycle_count += 1

        # status pulses come from registers, one cycle after the beat
        pulses = self.pulses
        self.pulses = {"overflow": overflow, "lost_beat": lost}
        return accepted, pulses


def run(beats_by_cycle, ready, cycles):
    """beats_by_cycle: {cycle: beat with data, user, last}; ready: callable or list per cycle."""
    buffer = Outbuf()
    accepted = []
    for t in range(cycles):
        tready = ready(t) if callable(ready) else ready[t]
        beat, _ = buffer.step(beats_by_cycle.get(t), tready)
        if beat is not None:
            accepted.append(beat)
    return accepted, buffer
