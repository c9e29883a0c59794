import math
from collections import deque
from dataclasses import dataclass, field

from .common import signed
from .timing import ACQUIRE, PULL_IN, PULL_IN_RANGE, TRACK, HfAid

ACC_W = 32
ACC_FRAC = 12
WINDOW_SHIFT = ACC_FRAC + 8
RUN_MAX = 15

HF_PULL = 0x06C
HF_CTRL = 0x070
HF_STATUS = 0x074
HF_FREQ = 0x078
HF_SHARED = 0x07C
HF_CTRL_RESET = 0x1083_02C0
HF_CTRL_WRITABLE = 0xFFFF_0FF1
HF_PULL_RESET = 0x0701_3653
HF_PULL_WRITABLE = 0x0F1F_3777

# angle of a shot sum: normalized to 23 or 24 bits, then vectoring in units of 2^-20 turn
SUM_DELAY = 2
ANGLE_SHIFTS = 16
ANGLE_LIMIT = 1 << 23
ANGLE_FLOOR = 1 << 22
ANGLE_STEPS = 16
ANGLE_TURN = 1 << 20
MOVE_DELAY = 37
START_DELAY = 2
ARCTANGENTS = [math.floor(ANGLE_TURN * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5)
               for i in range(ANGLE_STEPS)]

__all__ = ["ACQUIRE", "TRACK", "HeadFreq", "HfCfg", "HfFrame", "hf_cfg", "shot_angle"]


@dataclass
class HfCfg:
    aid_en: int = 0
    step_shift: int = 12
    confirm_frames: int = 2
    window: int = 131
    aided_limit: int = 16
    blocks: tuple = (3, 5, 6)
    shots: int = 3
    shot_results: int = 1
    win_shift: int = 7


def hf_cfg(value, pull=HF_PULL_RESET):
    """HF_CTRL and HF_PULL fields."""
    return HfCfg(aid_en=value & 1, step_shift=(value >> 4) & 15,
                 confirm_frames=(value >> 8) & 15, window=(value >> 16) & 255,
                 aided_limit=(value >> 24) & 255,
                 blocks=tuple((pull >> (4 * shot)) & 7 for shot in range(3)),
                 shots=(pull >> 12) & 3, shot_results=(pull >> 16) & 31,
                 win_shift=(pull >> 24) & 15)


def shot_angle(real, imag):
    """theta of a shot sum, a signed fraction of a turn in 2^16 per turn."""
    for _ in range(ANGLE_SHIFTS):
        if not (-ANGLE_LIMIT <= real < ANGLE_LIMIT and -ANGLE_LIMIT <= imag < ANGLE_LIMIT):
            real, imag = real >> 1, imag >> 1
        elif -ANGLE_FLOOR <= real < ANGLE_FLOOR and -ANGLE_FLOOR <= imag < ANGLE_FLOOR:
            real, imag = real << 1, imag << 1
    if real == 0 and imag == 0:
        return 0
    x, y, z = real, imag, 0
    if real < 0:
        x, y, z = -real, -imag, ANGLE_TURN >> 1
    for i in range(ANGLE_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ARCTANGENTS[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ARCTANGENTS[i]
        z %= ANGLE_TURN
    return signed(((z + 8) % ANGLE_TURN) >> 4, 16)


@dataclass
class HfFrame:
    """frame_i of one beam in one cycle."""
    active: int = 0
    strobe: int = 0
    mark: int = 0
    lost: int = 0


@dataclass
class HfState:
    """The registers that status_o shows."""
    valid: int = 0
    confirmed: int = 0
    freq: int = 0
    shared: int = 0
    shot: int = 0
    start: int = 0
    block: int = 0
    window: int = 0
    confirmed_set: list = field(default_factory=list)
    shared_set: list = field(default_factory=list)
    alone_set: list = field(default_factory=list)


def _limit(value):
    return min(max(value, -(1 << (ACC_W - 1))), (1 << (ACC_W - 1)) - 1)


def _bits(flags):
    return sum(int(bool(flag)) << beam for beam, flag in enumerate(flags))


def hf_read(state, offset):
    if offset == HF_STATUS:
        return (state.valid | state.confirmed << 1 | state.shot << 4
                | _bits(state.confirmed_set) << 8
                | _bits(state.shared_set) << 16 | _bits(state.alone_set) << 24)
    if offset == HF_FREQ:
        return (state.freq >> ACC_FRAC) & 0xFFFFF
    if offset == HF_SHARED:
        return (state.shared >> ACC_FRAC) & 0xFFFFF
    raise KeyError(offset)


class HeadFreq:
    """nrc_head_freq of a build of 2 to 4 beams, cycle by cycle."""

    def __init__(self, beams):
        self.beams = beams
        self.state = HfState(confirmed_set=[0] * beams, shared_set=[0] * beams,
                             alone_set=[0] * beams)
        self.aid = [HfAid() for _ in range(beams)]
        self.member = [0] * beams
        self.orders = [0] * beams
        self.runs = [0] * beams
        self.aided_strobes = [0] * beams
        self.aided_frames = [0] * beams
        self.frame_beats = 64
        self.after_reset = True
        self.gathering = 1
        self.gathered = 0
        self.sum_pipe = deque([(0, 0)] * SUM_DELAY)
        self.shot_sum = (0, 0)
        self.move_in = None
        self.starts = deque([0] * START_DELAY)
        self.apply_next = 0
        self.last_pick = beams - 1
        self.difference = None
        # counts of the events of the unit, which tests use to judge their stimulus
        self.events = {}

    def outputs(self):
        """aid_o of the coming cycle."""
        return [HfAid(**vars(aid)) for aid in self.aid]

    def read(self, offset):
        """HF_STATUS, HF_FREQ or HF_SHARED as status_o shows them in the coming cycle."""
        return hf_read(self.state, offset)

    def count(self, name):
        self.events[name] = self.events.get(name, 0) + 1

    def step(self, cfg, frame_beats, beam_in, frame_in):
        """One cycle: cfg is HfCfg and frame_beats FRAME_LEN.frame_beats of this cycle,
        beam_in the HfBeam and frame_in the HfFrame of every beam."""
        state = self.state
        beams = range(self.beams)
        aid_en = bool(cfg.aid_en)

        # membership of this cycle, and the results it sends toward S
        member = [int(aid_en and not state.valid and not state.alone_set[b]
                      and frame_in[b].active and beam_in[b].pull_in and not beam_in[b].held)
                  for b in beams]
        members = sum(member)
        parked = [int(aid_en and not state.valid and not state.alone_set[b]
                      and frame_in[b].active and beam_in[b].state == PULL_IN
                      and beam_in[b].held) for b in beams]

        # phasor results of every beam, counted while gathering and not just after a start
        offered = [b for b in beams if beam_in[b].phasor]
        counting = bool(self.gathering and not any(self.starts))
        counted = offered if counting else []
        if offered and not counting:
            self.count("results_not_counted")
        arriving = self.sum_pipe.popleft()
        self.sum_pipe.append((sum(beam_in[b].re for b in counted),
                              sum(beam_in[b].im for b in counted)))
        shot_sum = (self.shot_sum[0] + arriving[0], self.shot_sum[1] + arriving[1])
        gathering, gathered = self.gathering, self.gathered
        move_in = None if self.move_in is None else self.move_in - 1
        if counting and gathered + len(counted) >= max(cfg.shot_results, 1) * max(members, 1):
            # the last cycle of the shot, whose sum is complete two cycles later
            gathering, gathered, move_in = 0, 0, MOVE_DELAY
        elif counting:
            gathered += len(counted)
        move = move_in == 0

        # confirmation runs
        runs = list(self.runs)
        confirmed = [0] * self.beams
        for b in beams:
            ended = (not aid_en or not frame_in[b].active or beam_in[b].state != TRACK
                     or frame_in[b].lost)
            if ended:
                runs[b] = 0
            elif frame_in[b].mark:
                runs[b] = min(runs[b] + 1, RUN_MAX)
            confirmed[b] = int(not ended and runs[b] >= max(cfg.confirm_frames, 1))

        # aided frames, counted in the beam's own strobes against the frame length of the
        # cycle before
        frame_len = 16 * min(max(self.frame_beats, 32), 128)
        strobes = list(self.aided_strobes)
        frames = list(self.aided_frames)
        limit_hit = [0] * self.beams
        for b in beams:
            aided = (aid_en and state.valid and not state.alone_set[b]
                     and not state.confirmed_set[b])
            if not (frame_in[b].active and aided):
                strobes[b] = frames[b] = 0
            elif frame_in[b].strobe:
                strobes[b] += 1
                if strobes[b] == frame_len:
                    strobes[b] = 0
                    frames[b] = min(frames[b] + 1, 255)

                    # a limit written below the count is reached at the next frame end
                    if cfg.aided_limit and frames[b] >= cfg.aided_limit and not confirmed[b]:
                        limit_hit[b] = 1

        # drops
        lost_at_edge = any(state.confirmed_set[b] and not confirmed[b] and beam_in[b].at_edge
                           for b in beams)
        drop_causes = {
            "drop_last": state.confirmed and not any(confirmed),
            "drop_edge": lost_at_edge,
            "drop_limit": state.valid and not state.confirmed and any(limit_hit),
            "drop_disable": state.valid and not aid_en,
        }
        drop = any(drop_causes.values())
        for name, cause in drop_causes.items():
            if cause:
                self.count(name)
        first = bool(not drop and not state.confirmed and any(confirmed))

        # orders back to PULL_IN, and beams that go alone
        alone_go = [int(limit_hit[b] and state.confirmed and not drop) for b in beams]
        if drop:
            # a write of aid_en = 0 ends no confirmation for this test
            kept = [state.confirmed_set[b] and not beam_in[b].at_edge
                    and (confirmed[b] or not aid_en) for b in beams]
            orders = [int(frame_in[b].active and not kept[b]) for b in beams]
        else:
            orders = list(alone_go)
        if any(alone_go):
            self.count("alone")

        # step of H toward the confirmed beams, a pick then an apply
        step_to = None
        if state.confirmed and self.apply_next:
            if self.difference is not None and not drop:
                step_to = state.freq + (self.difference >> cfg.step_shift)
            self.difference = None
            self.apply_next = 0
        elif state.confirmed:
            pick = next((self.last_pick + k) % self.beams for k in range(1, self.beams + 1)
                        if state.confirmed_set[(self.last_pick + k) % self.beams])
            self.last_pick = pick
            self.difference = None if drop else beam_in[pick].acc - state.freq
            self.apply_next = 1
        else:
            self.apply_next = 0
            self.difference = None
            self.last_pick = self.beams - 1

        # a move of S at the end of the angle, dropped when the set is empty
        moved = None
        if move and members:
            theta = shot_angle(*shot_sum)
            value = state.shared + theta * (1 << (19 - state.block))
            moved = min(max(value, -PULL_IN_RANGE), PULL_IN_RANGE)
        elif move:
            self.count("angle_dropped")
        last = moved is not None and state.shot + 1 >= max(cfg.shots, 1)

        # shared integrator
        shared = state.shared
        provisional = None
        if not aid_en or drop:
            shared = 0
        elif state.valid:
            pass
        elif not members:
            shared = state.shared if any(parked) else 0
        elif moved is not None:
            shared = moved
            if last and not first:
                provisional = moved

        # starts of a shot, by an empty set or a move
        shot, block, win = state.shot, state.block, state.window
        start = int(not members or moved is not None or self.after_reset)
        if start:
            shot = state.shot + 1 if members and not last and not self.after_reset else 0
            block = max(cfg.blocks[shot], 2)
            win = min(cfg.win_shift, 12)
            gathering, gathered, move_in = 1, 0, None
            shot_sum = (0, 0)
            self.sum_pipe = deque([(0, 0)] * SUM_DELAY)
        if moved is not None:
            self.count("shot")

        # H, by the first of a drop, a first confirmation, a lock and an apply
        valid, confirmed_h, freq = state.valid, state.confirmed, state.freq
        if drop:
            valid, confirmed_h, freq = 0, 0, 0
        elif first:
            valid, confirmed_h = 1, 1
            if not state.valid:
                freq = beam_in[confirmed.index(1)].acc
            self.count("first_confirmation")
        elif provisional is not None:
            valid, confirmed_h, freq = 1, 0, provisional
            self.count("provisional")
        elif step_to is not None:
            freq = step_to

        # sets
        if drop or not aid_en:
            runs = [0] * self.beams
            confirmed = [0] * self.beams
            alone = [0] * self.beams
            member_next = [0] * self.beams
        else:
            alone = [int((state.alone_set[b] or alone_go[b]) and not confirmed[b]
                         and frame_in[b].active) for b in beams]
            member_next = member
        if drop:
            strobes = [0] * self.beams
            frames = [0] * self.beams

        # aid_o from what status_o shows in this cycle, membership of this cycle and orders
        # of the cycle before
        window = cfg.window << WINDOW_SHIFT
        aid = []
        for b in beams:
            aided = int(bool(state.valid and not state.alone_set[b]))
            pull = int(bool(aid_en and not state.valid and not state.alone_set[b]))
            aid.append(HfAid(aid=aided, valid=state.valid, member=member[b],
                             restart=self.orders[b], freq=state.freq,
                             low=_limit(state.freq - window), high=_limit(state.freq + window),
                             shared=state.shared, pull=pull, start=state.start,
                             block=state.block, window=state.window))

        self.aid = aid
        self.gathering, self.gathered, self.shot_sum = gathering, gathered, shot_sum
        self.after_reset = False
        self.move_in = move_in
        self.starts.append(start)
        self.starts.popleft()
        self.orders = orders
        self.member = member
        self.runs = runs
        self.aided_strobes, self.aided_frames = strobes, frames
        self.frame_beats = frame_beats
        self.state = HfState(valid=valid, confirmed=confirmed_h, freq=freq, shared=shared,
                             shot=shot, start=start, block=block, window=win,
                             confirmed_set=confirmed, shared_set=member_next, alone_set=alone)
