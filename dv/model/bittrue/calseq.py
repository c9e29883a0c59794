from dataclasses import dataclass, field

TAPS = 33
PRESETS = 8
CUTOFFS = 16
FLUSH_CYCLES = 4
SWAP_WAIT_CYCLES = 127
SWEEP_STEP = 6


@dataclass
class LoopEnable:
    gain: int = 1
    offset: int = 1
    timing: int = 1
    fd: int = 1
    lms: int = 1


@dataclass
class CalConfig:
    tmo_gain: int = 192
    tmo_offset: int = 128
    tmo_freq: int = 320
    tmo_phase: int = 180
    tmo_lms: int = 2180
    tmo_measure: int = 16384
    settle: int = 512
    preset_mask: int = 1
    cutoff_mask: int = 0
    retries: int = 2


@dataclass
class BeamStatus:
    gain_lock: int = 0
    offset_lock: int = 0
    freq_lock: int = 0
    phase_lock: int = 0
    sync_locked: int = 0
    swap_pending: int = 0


@dataclass
class CalResult:
    preset: int = 0
    valid: int = 0
    failed_step: int = 0
    cutoff: int = 0
    jitter: int = 0

    @property
    def word(self):
        return (self.preset | self.valid << 3 | self.failed_step << 4 | self.cutoff << 8
                | self.jitter << 16)


@dataclass
class CalInputs:
    start: int = 0
    abort: int = 0
    acquire: int = 0
    sweep: int = 0
    beam_mask: int = 0
    cfg: CalConfig = field(default_factory=CalConfig)
    mode: int = 0
    beam_enable: list = None
    loop_enable: LoopEnable = field(default_factory=LoopEnable)
    coef_write: list = None
    swap: list = None
    qm_select: int = 0
    qm_start: int = 0
    qm_done: int = 0
    qm_invalid: int = 0
    qm_jitter: int = 0
    status: list = None
    presets: list = None
    active_coef: list = None
    cutoffs: list = None


@dataclass
class CalOutputs:
    busy: int
    done: int
    fail: int
    step: int
    failed_beams: int
    results: list
    beam_enable: list
    loop_enable: list
    coef_write: list
    swap: list
    qm_select: int
    qm_start: int


LOCKS = ("gain_lock", "offset_lock", "freq_lock", "phase_lock", "sync_locked")

# loop enables of a masked beam by acquisition step
STEP_LOOPS = {
    1: LoopEnable(1, 0, 1, 1, 0),
    2: LoopEnable(1, 1, 1, 1, 0),
    3: LoopEnable(1, 1, 1, 1, 0),
    4: LoopEnable(1, 1, 1, 1, 0),
    5: LoopEnable(1, 1, 1, 1, 1),
}


def sweep_points(cfg, presets):
    points = []
    for number in range(PRESETS * CUTOFFS):
        preset, cutoff = divmod(number, CUTOFFS)
        if not (cfg.preset_mask >> preset) & 1:
            continue
        if cfg.cutoff_mask:
            if (cfg.cutoff_mask >> cutoff) & 1:
                points.append((number, preset, cutoff))
        elif presets[preset][1] == cutoff:
            points.append((number, preset, cutoff))
    return points


class Calseq:
    """Cycle model of the calibration sequencer. step() takes the inputs of one core cycle
    and returns the outputs of that cycle."""

    def __init__(self, num_beams=1):
        self.num_beams = num_beams
        self.results = [CalResult() for _ in range(num_beams)]
        self.passed = [0] * num_beams
        self.busy = 0
        self.done = 0
        self.fail = 0
        self.failed = 0
        self.process = None
        self.inputs = CalInputs()
        self.restore_flag = False
        self.saved = None
        self.finished = 0
        self._idle_state()

    def _idle_state(self):
        self.step_number = 0
        self.flushing = False
        self.sweep_loops = False
        self.mask = 0
        self.select = None
        self.write_q = [None] * self.num_beams
        self.swap_q = [None] * self.num_beams
        self.start_q = 0
        self.restoring = False

    def _outputs(self, inputs):
        beam_enable = list(inputs.beam_enable or [1] * self.num_beams)
        loops = [inputs.loop_enable] * self.num_beams
        coef_write = list(inputs.coef_write or [None] * self.num_beams)
        swap = list(inputs.swap or [None] * self.num_beams)
        qm_select = inputs.qm_select
        qm_start = inputs.qm_start
        if self.busy:
            for b in range(self.num_beams):
                if (self.mask >> b) & 1:
                    beam_enable[b] = 0 if self.flushing else 1
                    if self.flushing:
                        loops[b] = LoopEnable(0, 0, 0, 0, 0)
                    elif self.sweep_loops or self.step_number == 0:
                        loops[b] = LoopEnable()
                    else:
                        loops[b] = STEP_LOOPS[self.step_number]
            coef_write = list(self.write_q)
            swap = list(self.swap_q)
            qm_start = self.start_q
            if self.select is not None:
                qm_select = self.select
        step = SWEEP_STEP if self.busy and self.sweep_loops else self.step_number
        return CalOutputs(self.busy, self.done, self.fail, step if self.busy else 0,
                          self.failed, [CalResult(**vars(r)) for r in self.results],
                          beam_enable, loops, coef_write, swap, qm_select, qm_start)

    def outputs(self, inputs):
        """Outputs of the coming step, which depend on the state and the register inputs only."""
        return self._outputs(inputs)

    def step(self, inputs):
        self.inputs = inputs
        out = self._outputs(inputs)
        self.finished = 0

        if self.busy and inputs.abort and not self.restoring:
            self._abort()
        elif self.busy:
            self.write_q = [None] * self.num_beams
            self.swap_q = [None] * self.num_beams
            self.start_q = 0
            try:
                next(self.process)
            except StopIteration:
                self.process = None
                self.busy = 0
                self.done = 0 if self.restoring else 1
                self.fail = 1 if self.restoring else int(self.failed != 0)

                # a run that was not aborted turns every canceller on as busy falls
                self.finished = int(not self.restoring)
                self._idle_state()
        elif inputs.start and not inputs.abort:
            self.restore_flag = False
            self.mask = inputs.beam_mask & ((1 << self.num_beams) - 1)
            self.results = [CalResult() for _ in range(self.num_beams)]
            self.passed = [0] * self.num_beams
            self.failed = 0
            self.done = 0
            self.fail = 0
            self.busy = 1
            self.step_number = 1 if inputs.acquire else 0
            self.flushing = bool(inputs.acquire)
            self.sweep_loops = bool(inputs.sweep and not inputs.acquire)
            self.process = self._run(inputs.acquire, inputs.sweep)
        return out

    def _abort(self):
        # the next state decides: a sweep that ends in this cycle leaves nothing to restore
        beam = self.select
        restore = self.restore_flag and beam is not None and self.saved is not None
        if restore:
            try:
                next(self.process)
                restore = self.select is not None
            except StopIteration:
                restore = False
        mask = self.mask
        self.busy = 0
        self.done = 0
        self.fail = 1
        self._idle_state()
        self.process = None

        # the owned fields keep their sweep values until the restore ends
        if restore:
            coefficients, cutoff = self.saved
            self.busy = 1
            self.mask = mask
            self.sweep_loops = True
            self.select = beam
            self.restoring = True
            self.process = self._load(beam, coefficients, cutoff)

    def _bit_cycles(self):
        return 4 if self.inputs.mode else 2

    def _mark_failed(self, beam, step):
        self.failed |= 1 << beam
        self.results[beam].failed_step = step

    def _active(self):
        return [b for b in range(self.num_beams) if (self.mask >> b) & 1 and not (self.failed >> b) & 1]

    # Each generator segment is the logic of one cycle and sets the state shown in the next
    # one. A wait returns inside the segment of its last cycle, so that the caller can set the
    # state of the following step before it yields.

    def _run(self, acquire, sweep):
        if acquire:
            yield from self._acquire()
            if not sweep:
                # beam scan at num_beams, still showing step 5
                yield
                return
            self.sweep_loops = True
            yield
        if sweep:
            yield from self._sweep()

    def _acquire(self):
        for cycle in range(FLUSH_CYCLES):
            if cycle == FLUSH_CYCLES - 1:
                self.flushing = False
            yield

        limits = ("tmo_gain", "tmo_offset", "tmo_freq", "tmo_phase", "tmo_lms")
        self.elapsed = 0
        for step in range(1, 6):

            # a lock of any started step passes every step up to it
            def all_passed():
                active = self._active()
                for b in active:
                    status = self.inputs.status[b]
                    locked = [j for j in range(1, step + 1) if getattr(status, LOCKS[j - 1])]
                    if locked:
                        self.passed[b] = max(self.passed[b], locked[-1])
                return all(self.passed[b] >= step for b in active)

            def used_up():
                total = sum(getattr(self.inputs.cfg, name) for name in limits[:step])
                return self.elapsed // self._bit_cycles() >= total

            # only the phase and LMS steps fail a beam, with the first step it has not passed
            if not (yield from self._shared_wait(all_passed, used_up)) and step >= 4:
                for b in self._active():
                    if self.passed[b] < step:
                        self._mark_failed(b, self.passed[b] + 1)
            if step < 5:
                self.step_number = step + 1
                self.elapsed += 1
                yield

    def _shared_wait(self, condition, used_up):
        """Acquisition wait on the one count that runs from the first cycle of step 1."""
        while True:
            if condition():
                return True
            if used_up():
                return False
            self.elapsed += 1
            yield

    def _wait(self, condition, limit):
        """Checks from the current cycle on; True when the condition held, False when the
        limit ran out. A settling wait (no condition) is always True."""
        elapsed = 0
        while True:
            if condition is not None and condition():
                return True
            if elapsed == limit:
                return condition is None
            elapsed += 1
            yield

    def _swap_wait(self, beam):
        return self._wait(lambda: not self.inputs.status[beam].swap_pending, SWAP_WAIT_CYCLES)

    def _load(self, beam, coefficients, cutoff):
        """Steps 1 to 3 of a point; False when a swap wait timed out."""
        if not (yield from self._swap_wait(beam)):
            return False
        if not self.restore_flag and not self.restoring:
            self.saved = (list(self.inputs.active_coef[beam]) if self.inputs.active_coef else None,
                          self.inputs.cutoffs[beam] if self.inputs.cutoffs else None)
        yield
        # the table's registered read leaves the first load cycle without a write
        yield
        for index in range(TAPS):
            self.write_q[beam] = (index, coefficients[index])
            yield
        self.swap_q[beam] = cutoff
        self.restore_flag = True
        yield

        # the request is on the swap output in this cycle and the wait starts in the next
        yield
        return (yield from self._swap_wait(beam))

    def _sweep(self):
        for beam in range(self.num_beams):
            if beam not in self._active():
                yield
                continue
            self.select = beam
            yield

            best = None
            last_number = -1
            failed = False
            for number, preset, cutoff in sweep_points(self.inputs.cfg, self.inputs.presets):
                # point scan up to and including the point, then its first swap wait
                for _ in range(number - last_number):
                    yield
                last_number = number
                if not (yield from self._load(beam, self.inputs.presets[preset][0], cutoff)):
                    failed = True
                    break
                yield
                jitter = yield from self._measure()
                if jitter is not None and (best is None or jitter < best[0]):
                    best = (jitter, preset, cutoff)
                yield

                # next point
                yield

            if not failed:
                # point scan to number 127, then the apply
                for _ in range(PRESETS * CUTOFFS - 1 - last_number):
                    yield
                if best is None:
                    self._mark_failed(beam, SWEEP_STEP)
                else:
                    yield
                    if (yield from self._load(beam, self.inputs.presets[best[1]][0], best[2])):
                        self.results[beam] = CalResult(best[1], 1, 0, best[2], best[0])
                    else:
                        failed = True
            if failed:
                self._mark_failed(beam, SWEEP_STEP)
            self.select = None
            self.restore_flag = False
            self.saved = None

            # beam scan at the next index, which ends the run after the last beam
            yield

    def _measure(self):
        """Steps 4 and 5 with retries; the jitter of a valid window or None."""
        retries = 0
        while True:
            yield from self._wait(None, self._bit_cycles() * self.inputs.cfg.settle)
            yield
            self.start_q = 1
            yield

            # the start reaches the monitor in this cycle and the wait starts in the next
            yield
            seen = {}

            def done():
                if self.inputs.qm_done:
                    seen["invalid"] = self.inputs.qm_invalid
                    seen["jitter"] = self.inputs.qm_jitter
                    return True
                return False

            limit = self._bit_cycles() * self.inputs.cfg.tmo_measure
            if (yield from self._wait(done, limit)) and not seen["invalid"]:
                return seen["jitter"]
            if retries >= self.inputs.cfg.retries:
                return None
            retries += 1
            yield
