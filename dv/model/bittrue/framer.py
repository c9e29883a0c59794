from dataclasses import dataclass

DELAY = 47
DETECT_CYCLES = 4
SEND_CYCLES = 2
QUEUE_SPACING = 8

SEARCH = 0
LOCKED = 1
FLYWHEEL = 2
LOST = 3


@dataclass
class FrameCfg:
    enable: int = 1
    sync_pattern: int = 0xFF1C7C3C
    sync_mask: int = 0xFFFFFFFF
    sync_len: int = 32
    err_tol: int = 3
    window: int = 4
    loss_limit: int = 4
    frame_beats: int = 64

    @property
    def length(self):
        return min(self.sync_len, 32)

    @property
    def beats(self):
        return min(max(self.frame_beats, 32), 128)


@dataclass
class Beat:
    bits: list
    llrs: list
    erasures: list
    user: int
    last: int
    cycle: int = -1

    @property
    def data(self):
        value = 0
        for i in range(16):
            value |= (self.bits[i] & 1) << i
            value |= (self.llrs[i] & 63) << (16 + 6 * i)
            value |= (self.erasures[i] & 1) << (112 + i)
        return value


@dataclass
class FrameStart:
    slip: int
    unsync: int


@dataclass
class Events:
    sync_found: int = 0
    sync_missed: int = 0
    sync_lost: int = 0
    realign: int = 0
    slip: int = 0
    window_mark: int = 0
    miss_counted: int = 0
    dropped_bits: int = 0


class Framer:
    """Step-level framer. Beats carry the cycle they are sent from the packer."""

    def __init__(self, cfg=None):
        self.cfg = cfg or FrameCfg()
        self.beats = []
        self.events = []
        self.clear_state()
        self.frame_open = False

    def clear_state(self):
        self.history = 0
        self.received = 0
        self.state = SEARCH
        self.position = 0
        self.misses = 0
        self.line = []
        self.starts = {}
        self.defect_steps = []
        self.index = 0
        self.best = None
        self.hunt_start = None

    # packer

    def open_beat(self):
        self.beat_bits = []
        self.beat_llrs = []
        self.beat_erasures = []

    def send(self, last, cycle):
        fill = 16 - len(self.beat_bits)
        bits = self.beat_bits + [0] * fill
        llrs = self.beat_llrs + [0] * fill
        erasures = self.beat_erasures + [1] * fill
        self.frame_beat_count += 1
        user = 0
        if self.frame_beat_count == 1:
            user |= 1
        if self.frame_flags.slip:
            user |= 2
        if self.frame_flags.unsync:
            user |= 4
        if last and self.frame_beat_count < self.cfg.beats:
            user |= 8
        self.beats.append(Beat(bits, llrs, erasures, user, int(last), cycle))
        self.open_beat()
        if last:
            self.frame_open = False

    def pack(self, index, bit, cycle):
        start = self.starts.get(index)
        if start is not None:
            if self.frame_open and self.beat_bits:
                self.send(True, cycle)
            self.frame_open = True
            self.frame_beat_count = 0
            self.frame_flags = start
            self.open_beat()
        if not self.frame_open:
            return
        self.beat_bits.append(bit[0])
        self.beat_llrs.append(bit[1])
        self.beat_erasures.append(bit[2])
        if len(self.beat_bits) == 16:
            last = (self.frame_beat_count + 1 == self.cfg.beats) or (index + 1 in self.starts)
            self.send(last, cycle)

    # sync detection and grid

    def mark(self, first_bit, slip, unsync):
        self.starts[first_bit] = FrameStart(slip=slip, unsync=unsync)

    def offer(self, index, mismatches, rank, offset):
        key = (mismatches, rank)
        if self.best is None or key < self.best[0]:
            self.best = (key, index, offset)

    def accept(self, index, slip):
        _, best_index, offset = self.best
        self.best = None
        self.hunt_start = None
        self.state = LOCKED
        self.misses = 0
        self.position = index - best_index
        self.mark(best_index - (self.cfg.length - 1), slip, 0)
        return offset

    def detect(self, index, defect, search_en=1):
        cfg = self.cfg
        length = cfg.length
        frame = 16 * cfg.beats
        window = cfg.window
        limit = max(cfg.loss_limit, 1)
        events = Events()
        self.defect_steps.append(defect)

        compare = ((1 << length) - 1) & cfg.sync_mask
        mismatches = bin((self.history ^ cfg.sync_pattern) & compare).count("1")
        match = length > 0 and self.received >= length and mismatches <= cfg.err_tol
        self.position += 1

        if self.state in (LOCKED, FLYWHEEL):
            offset = self.position - frame
            if match and -window <= offset <= window:
                rank = 2 * offset if offset >= 0 else -2 * offset - 1
                self.offer(index, mismatches, rank, offset)
            if offset == window:
                if self.best is not None:
                    offset = self.best[2]
                    self.accept(index, int(offset != 0))
                    events.sync_found = 1
                    events.slip = int(offset != 0)
                    events.window_mark = int(offset == 0)
                    events.dropped_bits = max(offset, 0)
                else:
                    span = 2 * window + length
                    excused = any(self.defect_steps[-span:])
                    events.sync_missed = 1
                    if not excused:
                        self.misses += 1
                        events.miss_counted = 1
                    lost = not excused and self.misses >= limit
                    if lost:
                        self.state = LOST
                        events.sync_lost = 1
                    else:
                        self.state = FLYWHEEL
                    self.position = window
                    self.mark(index - window - (length - 1), 0, int(lost))
            return events

        # search and realignment take the best match of 2W + 1 steps from the first, and
        # only a match while search is enabled opens the span
        if match and (self.hunt_start is not None or search_en):
            if self.hunt_start is None:
                self.hunt_start = index
            self.offer(index, mismatches, 0, 0)
        if self.hunt_start is not None and index - self.hunt_start == 2 * window:
            realign = self.state == LOST
            first_bit = self.best[1] - (length - 1)
            if realign:
                for later in [k for k in self.starts if k > first_bit]:
                    del self.starts[later]
            self.accept(index, int(realign))
            events.sync_found = 1
            events.realign = int(realign)
        elif self.state == SEARCH:
            self.position = 0
        elif self.position == frame:
            self.position = 0
            self.mark(index - (length - 1), 0, 1)
        return events

    # per cycle

    def clear(self, cycle):
        if self.frame_open:
            self.send(True, cycle)
        self.clear_state()

    def step(self, bit, llr, erasure, defect, cycle, search_en=1):
        """One received bit, processed at the step in the given cycle. search_en is the
        registered sync search enable of that cycle."""
        index = self.index
        self.history = ((self.history << 1) | (bit & 1)) & 0xFFFFFFFF
        self.received += 1
        events = self.detect(index, int(bool(defect)), search_en)
        self.events.append((cycle + 1, events))
        self.line.append((bit, llr, erasure))
        if len(self.line) > DELAY:
            packed_index = index - DELAY
            self.pack(packed_index, self.line.pop(0), cycle)
        self.index += 1


def run_cycles(cycles, cfg=None, search=None):
    """cycles: list of (valid, bit, llr, erasure, defect, flush) on bit_i per cycle, and
    search the search_en_i of every cycle (always 1 when not given).
    Returns the beats with the cycle each appears on beat_o, and the status events."""
    framer = Framer(cfg)
    pending = []
    search_en = 0
    for t, (valid, bit, llr, erasure, defect, flush) in enumerate(cycles):
        while pending and pending[0][0] == t:
            _, item = pending.pop(0)
            if item is None:
                framer.clear(t)
            else:
                framer.step(*item, cycle=t, search_en=search_en)
        search_en = 1 if search is None else search[t]

        # a clear travels through the detection pipeline behind the bits before it
        if flush or not framer.cfg.enable:
            pending.append((t + DETECT_CYCLES, None))
        elif valid:
            pending.append((t + DETECT_CYCLES, (bit, llr, erasure, defect)))

    # two-entry queue releasing at most one beat every 8 cycles
    previous = None
    for beat in framer.beats:
        appear = beat.cycle + SEND_CYCLES
        if previous is not None:
            appear = max(appear, previous + QUEUE_SPACING)
        beat.cycle = appear
        previous = appear
    return framer.beats, framer.events
