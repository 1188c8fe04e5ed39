# ============================================================================
# tg_model.py : cycle-accurate reference model of the timing generator
# ============================================================================

import bisect
from collections import defaultdict, deque
from dataclasses import dataclass, field

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
PINS = 8
CHANNELS = 6
LANES = 2
SETS = 64
TABLE_WORDS = 7

LEAD = 6
ENTRY_LAT = 3
RETURN_LAT = 8
RESULT_LAT = 3
DRAIN_CYCLES = 8
RESET_SYNC = 2
FIFO_DEPTH = 16
QUEUE_DEPTH = 4
ROB_DEPTH = 32
CYCLE_BITS = 20
CYCLE_MASK = (1 << CYCLE_BITS) - 1
FRAC = 16
WORD_MASK = 0xFFFF_FFFF

IDLE, ARMED, RUNNING, DRAINING, CAL_ARMED, CALIBRATING = range(6)

D0, D1, CL, CH, CM, MASK, KEEP = range(7)
E0, E1, E2, E3, C0, C1 = range(6)
LANE_C0, LANE_C1 = 0, 1
ACT_LOW, ACT_HIGH, ACT_OFF = 0, 1, 2
ACT_STROBE, ACT_OPEN, ACT_CLOSE = 0, 1, 2
FMT_NRZ, FMT_RZ, FMT_RO, FMT_SBC = range(4)

ERR_UNDERRUN, ERR_TIMING, ERR_MACRO, ERR_ABORT, ERR_CAL_NOT_FOUND, ERR_CAL_RANGE = range(1, 7)
CAUSE_PAST, CAUSE_ORDER, CAUSE_FULL, CAUSE_WINDOW, CAUSE_ROB_FULL = range(5)
CAUSE_UNEXPECTED, CAUSE_MISSING = 0, 1
NO_VECTOR = 0xFFFF_FFFF
TRIG_HIGH = "high"

IRQ_DONE = 0
IRQ_CAL_DONE = 5
IRQ_BIT = {1: 1, 2: 2, 3: 3, 4: 4, 5: 6, 6: 7}

CAL_NOT_RUN, CAL_WRITTEN, CAL_NOT_FOUND, CAL_RANGE = range(4)
CAL_PHASE_CHANNEL = (C0, C1, E0, E1, E2, E3)
CAL_STEPS = 11
CAL_GAP = 2
CAL_HALF_WINDOW = 512
CAL_DECIDE_BEFORE = 4

# Register map
TG_ID = 0x5447_0001
ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_EN, ADDR_IRQ_FLAGS = 0x00, 0x04, 0x08, 0x0C, 0x10
ADDR_ERR_INFO, ADDR_ERR_VECTOR, ADDR_VECTOR_COUNT = 0x14, 0x18, 0x1C
ADDR_RESULT_COUNT, ADDR_FAIL_COUNT, ADDR_FIRST_FAIL, ADDR_FIRST_FAIL_V = 0x20, 0x24, 0x28, 0x2C
ADDR_CAL_PERIOD, ADDR_CAL_SAMPLES, ADDR_CAL_NOM_CMP, ADDR_CAL_NOM_DRV = 0x30, 0x34, 0x38, 0x3C
ADDR_CAL_CTRL = 0x40
ADDR_CAL_STATUS = 0x60
ADDR_PERIOD = 0x400
ADDR_DESKEW = 0x800
ADDR_TIMING = 0x1000

CMD_ARM, CMD_START, CMD_ABORT, CMD_CAL_ARM = 1, 2, 4, 8

PERIOD_MIN = 0x0001_0000
CAL_PERIOD_RESET = 16
CAL_SAMPLES_RESET = 2
CAL_NOM_CMP_RESET = 0x000400
CAL_NOM_DRV_RESET = 0x000600

READ_ONLY = {ADDR_ID, ADDR_STATUS, ADDR_ERR_INFO, ADDR_ERR_VECTOR, ADDR_VECTOR_COUNT,
             ADDR_RESULT_COUNT, ADDR_FAIL_COUNT, ADDR_FIRST_FAIL, ADDR_FIRST_FAIL_V}
PLAIN_REGS = READ_ONLY | {ADDR_CTRL, ADDR_IRQ_EN, ADDR_IRQ_FLAGS, ADDR_CAL_PERIOD,
                          ADDR_CAL_SAMPLES, ADDR_CAL_NOM_CMP, ADDR_CAL_NOM_DRV, ADDR_CAL_CTRL}


class ModelError(Exception):
    """The case drives the block into behaviour that the model cannot predict."""


# ----------------------------------------------------------------------------
# Time arithmetic
# ----------------------------------------------------------------------------
def round_edge(time):
    """Fire cycle and vernier code of a time in units of 2^-16 T.

    The time is rounded once to 2^-8 T with ties up (add 2^-9 T, truncate).
    """
    steps = (time + (1 << 7)) >> 8
    return steps >> 8, steps & 0xFF


def cycle_diff(later, earlier):
    """Signed difference of two fire cycles compared modulo 2^20."""
    diff = (later - earlier) & CYCLE_MASK
    return diff - (1 << CYCLE_BITS) if diff >> (CYCLE_BITS - 1) else diff


def issue_cycle(t0):
    """First cycle i with t0 - i < LEAD, for t0 in units of 2^-16 T."""
    return (t0 >> FRAC) - LEAD + 1


def result_cycle(complete, previous):
    """Cycle of a result: three after completion, one after the result ahead."""
    return max(complete + RESULT_LAT, previous + 1)


def signed10(value):
    value &= 0x3FF
    return value - 0x400 if value & 0x200 else value


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def compare_passes(code, high, low, glitch, window):
    if code == CL:
        passed = low and not high
    elif code == CH:
        passed = high and not low
    else:
        passed = not high and not low
    return passed and not (window and glitch)


# ----------------------------------------------------------------------------
# Event queue of one channel
# ----------------------------------------------------------------------------
class EventQueue:
    """Entry checks of section 8.2: past, order, full."""

    def __init__(self):
        self.pending = []
        self.last = None

    def clear(self):
        self.pending = []
        self.last = None

    def check(self, entry, fire):
        """Cause of the first failing check for an event offered in cycle entry, else None."""
        # Fire cycles are kept absolute here. The design compares them modulo
        # 2^20, which agrees because an offered event lies less than 2^17
        # cycles ahead and order is checked only against a pending event.
        if fire <= entry:
            return CAUSE_PAST
        if self.last is not None and self.last > entry and fire <= self.last:
            return CAUSE_ORDER
        if sum(1 for pending in self.pending if pending > entry) >= QUEUE_DEPTH:
            return CAUSE_FULL
        return None

    def take(self, entry, fire):
        self.pending = [pending for pending in self.pending if pending > entry]
        self.pending.append(fire)
        self.last = fire


# ----------------------------------------------------------------------------
# Calibration search of one pin in one phase
# ----------------------------------------------------------------------------
class Search:
    """Binary search of section 11.3, times in units of 2^-8 T."""

    def __init__(self, nominal, falling):
        self.nominal = nominal
        self.falling = falling
        self.step = 0
        self.low = nominal - CAL_HALF_WINDOW
        self.high = nominal + CAL_HALF_WINDOW
        self.time = self.low
        self.done = False

    def sees_change(self, count, samples):
        if self.falling:
            return count <= samples // 2
        return count >= samples // 2

    def decide(self, count, samples):
        """Take the decision of the current step.

        Returns None while the search goes on, ("not_found",) or ("found", t).
        """
        change = self.sees_change(count, samples)
        if self.step == 0:
            if change:
                self.done = True
                return ("not_found",)
        else:
            if change:
                self.high = self.time
            else:
                self.low = self.time
            if self.step == CAL_STEPS - 1:
                self.done = True
                if self.high == self.nominal + CAL_HALF_WINDOW:
                    return ("not_found",)
                return ("found", self.high)
        self.step += 1
        self.time = (self.low + self.high) // 2
        return None


def deskew_of(channel, nominal, found):
    """Deskew from a found time: moves a strobe onto the reference, a drive edge onto the strobe."""
    return found - nominal if channel in (C0, C1) else nominal - found


# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
@dataclass
class ApbExpect:
    """Expected response of one logged APB access.

    rdata is None when it is not defined (a write, or an access with PSLVERR).
    cycle is the exact completion cycle of a register access, earliest the
    lower bound for a timing memory access.
    """
    rdata: int = None
    rmask: int = WORD_MASK
    err: int = None
    cycle: int = None
    earliest: int = None
    stimulus: str = ""


@dataclass
class Prediction:
    take: list = field(default_factory=list)
    ev: list = field(default_factory=list)
    ref: list = field(default_factory=list)
    res: list = field(default_factory=list)
    trig: list = field(default_factory=list)
    fix: list = field(default_factory=list)
    irq: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    missing_apb: list = field(default_factory=list)


@dataclass
class RobEntry:
    seq: int
    compared: int
    last: bool
    fail: int = 0
    outstanding: int = 0
    complete: int = None


@dataclass
class Run:
    start: int
    next_t0: int
    end_issued: bool = False
    end_result: int = None
    last_result: int = -(1 << 30)
    rob: deque = field(default_factory=deque)


@dataclass
class Calibration:
    start: int
    period: int
    samples: int
    nom_compare: int
    nom_drive: int
    ref_enable: bool
    next_vector: int = 0
    next_decision: int = 0
    search: list = field(default_factory=lambda: [None] * PINS)
    counts: dict = field(default_factory=lambda: defaultdict(int))

    @property
    def step_vectors(self):
        return self.samples + CAL_GAP

    @property
    def phase_vectors(self):
        return CAL_STEPS * self.step_vectors

    @property
    def total_vectors(self):
        return len(CAL_PHASE_CHANNEL) * self.phase_vectors

    def issue_cycle(self, vector):
        return self.start + 1 + vector * self.period

    def decision_cycle(self, step):
        gap = (step + 1) * self.step_vectors - 1
        return self.issue_cycle(gap) + self.period - CAL_DECIDE_BEFORE

    @property
    def end_cycle(self):
        return self.issue_cycle(self.total_vectors)


def reset_windows(changes, last):
    """Cycles of internal reset as (first, last) pairs from the rst_ni changes.

    rst_ni is taken low at cycle 0 unless a change says otherwise. A rise in
    cycle r keeps the synchronized reset through cycle r + 2.
    """
    windows = []
    low_from = 0
    for cycle, value in sorted(changes):
        if value == 0 and low_from is None:
            low_from = cycle
        elif value == 1 and low_from is not None:
            windows.append((low_from, cycle + RESET_SYNC))
            low_from = None
    if low_from is not None:
        windows.append((low_from, last))
    merged = []
    for first, end in windows:
        if merged and first <= merged[-1][1] + 1:
            merged[-1] = (merged[-1][0], max(merged[-1][1], end))
        else:
            merged.append((first, end))
    return merged


# ----------------------------------------------------------------------------
# One instance
# ----------------------------------------------------------------------------
class Instance:
    """One tmu_tg_top instance, fed with the case and the stimulus of the log.

    run() returns the Prediction of every DUT output. step(c) reads the state
    held during cycle c and schedules every change for cycle c + 1 or later.
    """

    def __init__(self, index, case, log, responder=None):
        self.index = index
        self.responder = responder
        self.issued = []
        self.end = log.end
        self.case_apb = case.apb_of(index)
        self.log_apb = [item for item in log.apb if item.instance == index]
        self.starts = set(log.start)
        self.source = case.vec_of(index)
        self.returns = defaultdict(dict)
        for _, cycle, pin, lane, high, low, glitch in (r for r in log.ret if r[0] == index):
            if not 0 <= lane < LANES:
                raise ModelError(f"return on lane {lane}")
            if (pin, lane) in self.returns[cycle]:
                raise ModelError(f"two returns of pin {pin} lane {lane} in cycle {cycle}")
            self.returns[cycle][(pin, lane)] = (high, low, glitch)
        self.windows = reset_windows([(c, v) for i, c, v in log.rst if i == index], log.end)
        self.window_starts = [first for first, _ in self.windows]

        self.apb_at = {}
        for position, item in enumerate(self.log_apb):
            if item.cycle in self.apb_at:
                raise ModelError(f"two APB completions in cycle {item.cycle}")
            self.apb_at[item.cycle] = position

        self.out = Prediction()
        self.out.apb = [ApbExpect() for _ in self.log_apb]
        self.timing = {}
        self.source_next = 0
        self.source_from = self.source[0][0] if self.source else None
        self.last_fix = None
        self.last_irq = None
        self.reset_state()

    # ------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------
    def in_reset(self, cycle):
        pos = bisect.bisect_right(self.window_starts, cycle) - 1
        return pos >= 0 and cycle <= self.windows[pos][1]

    def reset_state(self):
        self.state = IDLE
        self.fifo = deque()
        self.end_taken = False
        self.driver_on = [False] * PINS
        self.irq_en = 0
        self.flags = 0
        self.flag_clear = 0
        self.flag_sets = defaultdict(int)
        self.record = None
        self.record_claimed = False
        self.record_at = {}
        self.vector_count = 0
        self.result_count = 0
        self.fail_count = 0
        self.first_fail = 0
        self.first_fail_vector = 0
        self.cal_period = CAL_PERIOD_RESET
        self.cal_samples = CAL_SAMPLES_RESET
        self.cal_nom_compare = CAL_NOM_CMP_RESET
        self.cal_nom_drive = CAL_NOM_DRV_RESET
        self.cal_ctrl = 0
        self.cal_status = [[CAL_NOT_RUN] * CHANNELS for _ in range(PINS)]
        self.period = [PERIOD_MIN] * SETS
        self.deskew = [[0] * CHANNELS for _ in range(PINS)]
        self.queues = [[EventQueue() for _ in range(CHANNELS)] for _ in range(PINS)]
        self.fire = defaultdict(list)
        self.ref_fire = {}
        self.trig_fire = set()
        self.max_fire = -1
        self.due = defaultdict(dict)
        self.entries = {}
        self.schedule = defaultdict(list)
        self.fixture = 0
        self.fixture_at = {}
        self.irq = 0
        self.abort = None
        self.run_state = None
        self.cal = None

    def at(self, cycle, action):
        self.schedule[cycle].append(action)

    # ------------------------------------------------------------------
    # Main loop
    # ------------------------------------------------------------------
    def run(self):
        resetting = False
        for cycle in range(self.end + 1):
            if self.in_reset(cycle):
                if not resetting:
                    self.reset_state()
                    resetting = True
                self.record_levels(cycle)
                position = self.apb_at.get(cycle)
                if position is not None:
                    self.out.apb[position] = ApbExpect()
                continue
            resetting = False
            self.step(cycle)
        self.apb_timing()
        return self.out

    def respond(self, c, pin, channel, code, action):
        """Closed-loop returns for self-tests: responder(pin, lane, cycle, code) -> bits."""
        if channel == C0 and action == ACT_STROBE:
            lane = LANE_C0
        elif channel == C1 and action in (ACT_STROBE, ACT_CLOSE):
            lane = LANE_C1
        else:
            return
        bits = self.responder(pin, lane, c, code)
        if bits is not None:
            self.returns[c + RETURN_LAT][(pin, lane)] = bits

    def record_levels(self, cycle):
        if self.fixture != self.last_fix:
            self.out.fix.append((cycle, self.fixture))
            self.last_fix = self.fixture
        if self.irq != self.last_irq:
            self.out.irq.append((cycle, self.irq))
            self.last_irq = self.irq

    def step(self, c):
        for action in self.schedule.pop(c, ()):
            action(c)
        if c in self.fixture_at:
            self.fixture = self.fixture_at.pop(c)
        self.flags = (self.flags & ~self.flag_clear) | self.flag_sets.pop(c, 0)
        self.flag_clear = 0
        record = self.record_at.pop(c, None)
        if record is not None and self.record is None:
            self.record = record

        state = self.state
        live = self.abort is None or c < self.abort

        # outputs of this cycle
        self.record_levels(c)
        for pin, channel, code, action in sorted(self.fire.pop(c, ())):
            self.out.ev.append((c, pin, channel, code, action))
            if self.responder is not None:
                self.respond(c, pin, channel, code, action)
        ref = self.ref_fire.pop(c, None)
        if ref is not None:
            self.out.ref.append((c,) + ref)
        if c in self.trig_fire:
            self.trig_fire.discard(c)
            self.out.trig.append((c, TRIG_HIGH))
        ready = (state in (ARMED, RUNNING) and len(self.fifo) < FIFO_DEPTH
                 and not self.end_taken)
        irq_next = 1 if self.flags & self.irq_en else 0

        # register access, read against this cycle's state
        errors = []
        command = 0
        position = self.apb_at.get(c)
        if position is not None:
            command = self.access(c, position, state, live, errors)

        # results, returns, queue entry, issue, decisions
        if self.run_state is not None:
            self.results(c)
        if state in (RUNNING, CALIBRATING) and live:
            self.check_returns(c, errors)
        self.due.pop(c, None)
        entry = self.entries.pop(c, None)
        if entry is not None and live:
            self.enter(c, entry, errors)
        if state == RUNNING and live:
            self.issue_run(c, errors)
        if state == CALIBRATING and live:
            self.issue_cal(c)
            if c == self.cal.decision_cycle(self.cal.next_decision):
                self.decide(c, errors)

        # start
        if state in (ARMED, CAL_ARMED) and not command & CMD_ABORT:
            if command & CMD_START or c in self.starts:
                if state == ARMED:
                    self.start_run(c)
                else:
                    self.start_cal(c)

        # vector source
        if self.source_next < len(self.source) and c >= self.source_from:
            if ready:
                word = self.source[self.source_next][1] & WORD_MASK
                self.out.take.append((c, word))
                self.fifo.append((word, c, self.period[(word >> 24) & 0x3F]))
                if word >> 30 & 1:
                    self.end_taken = True
                self.source_next += 1
                if self.source_next < len(self.source):
                    self.source_from = max(self.source[self.source_next][0], c + 1)

        # errors and ends, an error in the last cycle of a run does not abort it
        self.detect(c, errors, may_abort=not (self.abort is None and self.ending(c)))
        if self.abort is None:
            self.check_end(c)
        self.irq = irq_next

    # ------------------------------------------------------------------
    # Errors and abort
    # ------------------------------------------------------------------
    def detect(self, c, errors, may_abort=True):
        if not errors:
            return
        errors = [(code, pin, chan, cause, self.vector_count if vector is None else vector)
                  for code, pin, chan, cause, vector in errors]
        for error in errors:
            self.flag_sets[c + 2] |= 1 << IRQ_BIT[error[0]]
        if not self.record_claimed:
            self.record_claimed = True
            self.record_at[c + 2] = min(errors)
        if any(error[0] <= ERR_ABORT for error in errors) and self.abort is None and may_abort:
            self.begin_abort(c + 1)

    def begin_abort(self, a):
        self.abort = a
        for cycle in [cycle for cycle in self.fire if cycle > a]:
            del self.fire[cycle]
        for cycle in [cycle for cycle in self.ref_fire if cycle > a]:
            del self.ref_fire[cycle]
        self.trig_fire = {cycle for cycle in self.trig_fire if cycle <= a}
        for cycle in [cycle for cycle in self.fixture_at if cycle > a]:
            del self.fixture_at[cycle]
        self.fire[a + 1] = [(pin, E3, 0, ACT_OFF) for pin in range(PINS)]
        self.at(a + 1, self.enter_draining)
        self.at(a + 1 + DRAIN_CYCLES, self.leave_draining)

    def enter_draining(self, c):
        self.state = DRAINING
        self.fifo.clear()
        self.driver_on = [False] * PINS

    def leave_draining(self, c):
        self.state = IDLE
        self.fixture = 0
        self.abort = None
        self.run_state = None
        self.cal = None
        self.due.clear()
        self.entries.clear()

    def ending(self, c):
        """True when c is the last cycle of a run or calibration."""
        run, cal = self.run_state, self.cal
        return (run is not None and self.state == RUNNING and run.end_result is not None
                and c >= self.max_fire) or (cal is not None and self.state == CALIBRATING
                                            and c == cal.end_cycle)

    def check_end(self, c):
        run = self.run_state
        if run is not None and self.state == RUNNING and run.end_result is not None \
                and c >= self.max_fire:
            self.run_state = None
            self.flag_sets[c + 1] |= 1 << IRQ_DONE
            self.at(c + 1, self.become_idle)
        cal = self.cal
        if cal is not None and self.state == CALIBRATING and c == cal.end_cycle:
            self.cal = None
            self.flag_sets[c + 1] |= 1 << IRQ_CAL_DONE
            self.fixture_at[c + 1] = 0
            self.driver_on = [False] * PINS
            self.at(c + 1, self.become_idle)

    def become_idle(self, c):
        self.state = IDLE

    # ------------------------------------------------------------------
    # Register access
    # ------------------------------------------------------------------
    def decode(self, addr):
        """(kind, index) of a mapped word address, or None."""
        if addr & 3:
            return None
        if addr in PLAIN_REGS:
            return ("reg", addr)
        if ADDR_CAL_STATUS <= addr < ADDR_CAL_STATUS + 4 * PINS:
            return ("cal_status", (addr - ADDR_CAL_STATUS) >> 2)
        if ADDR_PERIOD <= addr < ADDR_PERIOD + 4 * SETS:
            return ("period", (addr - ADDR_PERIOD) >> 2)
        if ADDR_DESKEW <= addr < ADDR_DESKEW + 0x20 * PINS:
            pin, channel = (addr - ADDR_DESKEW) >> 5, (addr >> 2) & 7
            return ("deskew", (pin, channel)) if channel < CHANNELS else None
        if ADDR_TIMING <= addr < ADDR_TIMING + 0x800 * PINS:
            pin, tset, word = (addr - ADDR_TIMING) >> 11, (addr >> 5) & 0x3F, (addr >> 2) & 7
            return ("timing", (pin, tset, word)) if word < TABLE_WORDS else None
        return None

    def read_reg(self, addr, state):
        record = self.record or (0, 0, 0, 0, 0)
        code, pin, chan, cause, vector = record
        values = {
            ADDR_ID: TG_ID,
            ADDR_CTRL: 0,
            ADDR_STATUS: state | len(self.fifo) << 4 | int(self.end_taken) << 9,
            ADDR_IRQ_EN: self.irq_en,
            ADDR_IRQ_FLAGS: self.flags,
            ADDR_ERR_INFO: code | cause << 4 | pin << 8 | chan << 12,
            ADDR_ERR_VECTOR: vector,
            ADDR_VECTOR_COUNT: self.vector_count,
            ADDR_RESULT_COUNT: self.result_count,
            ADDR_FAIL_COUNT: self.fail_count,
            ADDR_FIRST_FAIL: self.first_fail,
            ADDR_FIRST_FAIL_V: self.first_fail_vector,
            ADDR_CAL_PERIOD: self.cal_period,
            ADDR_CAL_SAMPLES: self.cal_samples,
            ADDR_CAL_NOM_CMP: self.cal_nom_compare,
            ADDR_CAL_NOM_DRV: self.cal_nom_drive,
            ADDR_CAL_CTRL: self.cal_ctrl,
        }
        return values[addr]

    def timing_word(self, pin, tset, word):
        """(value, defined bits) of a timing memory word."""
        return self.timing.get((pin, tset, word), (0, 0))

    @staticmethod
    def timing_bits(word):
        return 0xFF_FFFF if word < TABLE_WORDS - 1 else 0x7

    def cal_config_legal(self):
        compare, drive, period = self.cal_nom_compare, self.cal_nom_drive, self.cal_period << 8
        return (2 * 256 <= compare and compare + 2 * 256 <= period
                and 4 * 256 <= drive and drive + 4 * 256 <= period)

    def access(self, c, position, state, live, errors):
        """Response of the access completing in cycle c; returns the accepted command bits."""
        item = self.log_apb[position]
        expect = self.out.apb[position]
        target = self.decode(item.addr)
        idle = state == IDLE

        if not item.write:
            expect.err = 0
            if target is None or (target[0] == "timing" and not idle):
                expect.err = 1
                return 0
            kind, index = target
            if kind == "reg":
                expect.rdata = self.read_reg(index, state)
            elif kind == "cal_status":
                expect.rdata = sum(self.cal_status[index][chan] << (2 * chan)
                                   for chan in range(CHANNELS))
            elif kind == "period":
                expect.rdata = self.period[index]
            elif kind == "deskew":
                expect.rdata = self.deskew[index[0]][index[1]] & WORD_MASK
            else:
                value, defined = self.timing_word(*index)
                expect.rdata = value
                expect.rmask = defined | (WORD_MASK & ~self.timing_bits(index[2]))
            return 0

        # writes: PRDATA carries no value
        expect.err = 0
        mask = strobe_mask(item.strb)
        if target is None:
            expect.err = 1
            return 0
        if mask == 0:
            return 0
        kind, index = target
        data = item.wdata

        def merged(old):
            return (old & ~mask | data & mask) & WORD_MASK

        if kind == "cal_status" or (kind == "reg" and index in READ_ONLY):
            expect.err = 1
            return 0
        if kind in ("period", "deskew", "timing") and not idle:
            expect.err = 1
            return 0

        if kind == "period":
            value = merged(self.period[index])
            if value < PERIOD_MIN:
                expect.err = 1
                return 0
            self.at(c + 1, lambda _, s=index, v=value: self.period.__setitem__(s, v))
            return 0
        if kind == "deskew":
            value = merged(self.deskew[index[0]][index[1]] & 0x3FF)
            if (value >> 8 & 3) not in (0, 3):
                expect.err = 1
                return 0
            pin, chan = index
            self.at(c + 1, lambda _, p=pin, ch=chan, v=signed10(value):
                    self.deskew[p].__setitem__(ch, v))
            return 0
        if kind == "timing":
            old, defined = self.timing_word(*index)
            bits = self.timing_bits(index[2])
            value = merged(old) & bits
            defined = (defined | mask) & bits
            self.at(c + 1, lambda _, k=index, v=value, d=defined:
                    self.timing.__setitem__(k, (v, d)))
            return 0

        addr = index
        if addr in (ADDR_CAL_PERIOD, ADDR_CAL_SAMPLES, ADDR_CAL_NOM_CMP, ADDR_CAL_NOM_DRV,
                    ADDR_CAL_CTRL) and state in (CAL_ARMED, CALIBRATING):
            expect.err = 1
            return 0
        if addr == ADDR_CTRL:
            return self.command(c, data & mask & 0xF, state, live, errors, expect)
        if addr == ADDR_IRQ_EN:
            value = merged(self.irq_en) & 0xFF
            self.at(c + 1, lambda _, v=value: setattr(self, "irq_en", v))
        elif addr == ADDR_IRQ_FLAGS:
            self.flag_clear = data & mask & 0xFF
        elif addr == ADDR_CAL_PERIOD:
            value = merged(self.cal_period) & 0xFF
            if value < 12:
                expect.err = 1
                return 0
            self.write_cal(c, state, "cal_period", value)
        elif addr == ADDR_CAL_SAMPLES:
            value = merged(self.cal_samples) & 0x7
            if value > 4:
                expect.err = 1
                return 0
            self.write_cal(c, state, "cal_samples", value)
        elif addr == ADDR_CAL_NOM_CMP:
            self.write_cal(c, state, "cal_nom_compare", merged(self.cal_nom_compare) & 0xFF_FFFF)
        elif addr == ADDR_CAL_NOM_DRV:
            self.write_cal(c, state, "cal_nom_drive", merged(self.cal_nom_drive) & 0xFF_FFFF)
        elif addr == ADDR_CAL_CTRL:
            self.write_cal(c, state, "cal_ctrl", merged(self.cal_ctrl) & 1)
        return 0

    def write_cal(self, c, state, name, value):
        self.at(c + 1, lambda _, n=name, v=value: setattr(self, n, v))

    def command(self, c, bits, state, live, errors, expect):
        if bin(bits).count("1") > 1:
            expect.err = 1
            return 0
        if bits == CMD_ARM:
            if state != IDLE:
                expect.err = 1
                return 0
            self.at(c + 1, self.do_arm)
        elif bits == CMD_CAL_ARM:
            if state != IDLE or not self.cal_config_legal():
                expect.err = 1
                return 0
            self.at(c + 1, self.do_cal_arm)
        elif bits == CMD_START:
            if state not in (ARMED, CAL_ARMED):
                expect.err = 1
                return 0
        elif bits == CMD_ABORT:
            if state in (ARMED, CAL_ARMED):
                self.at(c + 1, self.do_disarm)
            elif state in (RUNNING, CALIBRATING) and live:
                errors.append((ERR_ABORT, 0, 0, 0, None))
        return bits

    def clear_record(self):
        self.vector_count = 0
        self.result_count = 0
        self.fail_count = 0
        self.first_fail = 0
        self.first_fail_vector = 0
        self.record = None
        self.record_claimed = False
        self.end_taken = False

    def do_arm(self, c):
        self.clear_record()
        self.state = ARMED

    def do_cal_arm(self, c):
        self.clear_record()
        self.cal_status = [[CAL_NOT_RUN] * CHANNELS for _ in range(PINS)]
        self.state = CAL_ARMED

    def do_disarm(self, c):
        self.fifo.clear()
        self.state = IDLE

    # ------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------
    def clear_queues(self):
        for pin in range(PINS):
            for chan in range(CHANNELS):
                self.queues[pin][chan].clear()

    def start_run(self, s):
        self.clear_queues()
        self.max_fire = -1
        self.run_state = Run(start=s, next_t0=(s + LEAD) << FRAC)
        self.at(s + 1, lambda _: setattr(self, "state", RUNNING))

    def offset(self, pin, tset, chan):
        value, defined = self.timing_word(pin, tset, chan)
        if defined & 0xFF_FFFF != 0xFF_FFFF:
            raise ModelError(f"pin {pin} uses offset word {chan} of timing set {tset},"
                             " which was never written")
        return value

    def config(self, pin, tset):
        value, defined = self.timing_word(pin, tset, TABLE_WORDS - 1)
        if defined & 7 != 7:
            raise ModelError(f"pin {pin} uses timing set {tset}, whose word 6 was never written")
        return value & 3, value >> 2 & 1

    def edge(self, t0, pin, tset, chan):
        return round_edge(t0 + (self.offset(pin, tset, chan) << 8)
                          + (self.deskew[pin][chan] << 8))

    def vector_events(self, word, t0):
        """Events of a pattern vector as (pin, channel, code, action, fire, lane, bad window)."""
        tset = (word >> 24) & 0x3F
        events = []
        compared = 0
        for pin in range(PINS):
            code = (word >> (3 * pin)) & 7
            if code in (D0, D1):
                fmt, _ = self.config(pin, tset)
                level = code
                drives = {FMT_NRZ: [(E1, level)],
                          FMT_RZ: [(E1, level), (E2, ACT_LOW)],
                          FMT_RO: [(E1, level), (E2, ACT_HIGH)],
                          FMT_SBC: [(E0, 1 - level), (E1, level), (E2, 1 - level)]}[fmt]
                for chan, action in drives:
                    fire, vernier = self.edge(t0, pin, tset, chan)
                    events.append((pin, chan, vernier, action, fire, None, False))
                self.driver_on[pin] = True
            elif code in (CL, CH, CM, MASK):
                _, window = self.config(pin, tset) if code != MASK else (0, 0)
                if self.driver_on[pin]:
                    fire, vernier = self.edge(t0, pin, tset, E3)
                    events.append((pin, E3, vernier, ACT_OFF, fire, None, False))
                    self.driver_on[pin] = False
                if code == MASK:
                    continue
                compared |= 1 << pin
                fire, vernier = self.edge(t0, pin, tset, C0)
                if not window:
                    lane = (LANE_C0, code, False)
                    events.append((pin, C0, vernier, ACT_STROBE, fire, lane, False))
                else:
                    events.append((pin, C0, vernier, ACT_OPEN, fire, None, False))
                    bad = self.offset(pin, tset, C1) <= self.offset(pin, tset, C0)
                    fire, vernier = self.edge(t0, pin, tset, C1)
                    events.append((pin, C1, vernier, ACT_CLOSE, fire, (LANE_C1, code, True), bad))
        return events, compared

    def issue_run(self, c, errors):
        run = self.run_state
        if run.end_issued or run.next_t0 - (c << FRAC) >= LEAD << FRAC:
            return
        if not self.fifo or self.fifo[0][1] > c - ENTRY_LAT:
            errors.append((ERR_UNDERRUN, 0, 0, 0, self.vector_count))
            return
        word, _, period = self.fifo.popleft()
        seq = self.vector_count
        self.issued.append((c, seq, run.next_t0))
        self.vector_count = (self.vector_count + 1) & WORD_MASK
        t0 = run.next_t0
        run.next_t0 += period
        if len(run.rob) >= ROB_DEPTH:
            errors.append((ERR_TIMING, 0, 0, CAUSE_ROB_FULL, seq))
        last = bool(word >> 30 & 1)
        if word >> 31 & 1:
            self.trigger(t0)
        events, compared = self.vector_events(word, t0)
        entry = RobEntry(seq=seq, compared=compared, last=last)
        if compared:
            entry.outstanding = bin(compared).count("1")
        else:
            entry.complete = c + ENTRY_LAT
        run.rob.append(entry)
        self.entries[c + ENTRY_LAT] = ("run", seq, entry, events)
        if last:
            run.end_issued = True

    def trigger(self, t0):
        """Pulse of a TRIG vector in the cycle of the integer part of its t0."""
        pulse = t0 >> FRAC
        if pulse in self.trig_fire:
            raise ModelError(f"two trigger pulses in cycle {pulse}")
        self.trig_fire.add(pulse)
        self.max_fire = max(self.max_fire, pulse)

    def enter(self, c, entry, errors):
        kind, seq, owner, events = entry
        for pin, chan, vernier, action, fire, lane, bad in sorted(events):
            queue = self.queues[pin][chan]
            cause = queue.check(c, fire)
            if cause is None and bad:
                cause = CAUSE_WINDOW
            if cause is not None:
                errors.append((ERR_TIMING, pin, chan, cause, seq))
                continue
            queue.take(c, fire)
            self.fire[fire].append((pin, chan, vernier, action))
            self.max_fire = max(self.max_fire, fire)
            if lane is not None:
                self.due[fire + RETURN_LAT][(pin, lane[0])] = (kind, seq, owner, lane)

    def check_returns(self, c, errors):
        due = self.due.get(c, {})
        present = self.returns.get(c, {})
        for key in sorted(set(due) | set(present)):
            pin, lane = key
            if key not in present:
                errors.append((ERR_MACRO, pin, C0 + lane, CAUSE_MISSING, due[key][1]))
                continue
            if key not in due:
                errors.append((ERR_MACRO, pin, C0 + lane, CAUSE_UNEXPECTED, NO_VECTOR))
                continue
            high, low, glitch = present[key]
            kind, seq, owner, info = due[key]
            if kind == "run":
                _, code, window = info
                if not compare_passes(code, high, low, glitch, window):
                    owner.fail |= 1 << pin
                owner.outstanding -= 1
                if owner.outstanding == 0:
                    owner.complete = c
            else:
                search = self.cal.search[pin] if self.cal is not None else None
                if search is not None and not search.done and high:
                    self.cal.counts[(pin, owner)] += 1

    def results(self, c):
        run = self.run_state
        if self.abort is not None and c == self.abort + 1:
            if run.end_result is None:
                word = (self.result_count & 0x7FFF) << 16 | 1 << 31
                self.emit_result(c, word, 0, True, None)
                run.end_result = c
            return
        if self.abort is not None and c > self.abort:
            return
        if not run.rob or run.rob[0].complete is None:
            return
        head = run.rob[0]
        cycle = result_cycle(head.complete, run.last_result)
        if cycle < c:
            raise ModelError(f"result of vector {head.seq} missed its cycle {cycle}")
        if cycle != c:
            return
        run.rob.popleft()
        run.last_result = c
        word = head.fail | head.compared << 8 | (head.seq & 0x7FFF) << 16
        self.emit_result(c, word, head.fail, head.last, head.seq)
        if head.last:
            run.end_result = c

    def emit_result(self, c, word, fail, last, seq):
        self.out.res.append((c, word, int(last)))
        self.result_count = (self.result_count + 1) & WORD_MASK
        if fail:
            if not self.first_fail >> 31:
                self.first_fail = 1 << 31 | fail
                self.first_fail_vector = seq
            self.fail_count = (self.fail_count + 1) & WORD_MASK

    # ------------------------------------------------------------------
    # Calibration
    # ------------------------------------------------------------------
    def start_cal(self, s):
        self.clear_queues()
        self.cal = Calibration(start=s, period=self.cal_period, samples=16 << self.cal_samples,
                               nom_compare=self.cal_nom_compare, nom_drive=self.cal_nom_drive,
                               ref_enable=bool(self.cal_ctrl & 1))
        self.driver_on = [False] * PINS
        self.fire[s + 1].extend((pin, E3, 0, ACT_OFF) for pin in range(PINS))
        self.max_fire = s + 1
        self.fixture_at[s + 1] = 1
        self.fixture_at[self.cal.issue_cycle(2 * self.cal.phase_vectors)] = 2
        self.at(s + 1, lambda _: setattr(self, "state", CALIBRATING))

    def issue_cal(self, c):
        cal = self.cal
        vector = cal.next_vector
        if vector >= cal.total_vectors or c != cal.issue_cycle(vector):
            return
        cal.next_vector += 1
        t0 = (c + LEAD - 1) << FRAC
        self.issued.append((c, self.vector_count, t0))
        self.vector_count = (self.vector_count + 1) & WORD_MASK
        phase, within = divmod(vector, cal.phase_vectors)
        step = vector // cal.step_vectors
        sample = vector % cal.step_vectors < cal.samples
        chan = CAL_PHASE_CHANNEL[phase]
        compare_phase = chan in (C0, C1)

        if within == 0:
            for pin in range(PINS):
                if compare_phase:
                    cal.search[pin] = Search(cal.nom_compare, False)
                elif self.cal_status[pin][C0] == CAL_WRITTEN:
                    cal.search[pin] = Search(cal.nom_drive, chan == E3)
                else:
                    cal.search[pin] = None

        if compare_phase and cal.ref_enable:
            half = cal.period << (FRAC - 1)
            rise = t0 + (cal.nom_compare << 8)
            for time, action in ((rise, ACT_HIGH), (rise + half, ACT_LOW)):
                fire, vernier = round_edge(time)
                if fire in self.ref_fire:
                    raise ModelError(f"two reference events in cycle {fire}")
                self.ref_fire[fire] = (vernier, action)

        if not sample:
            return
        events = []
        for pin in range(PINS):
            search = cal.search[pin]
            if search is None:
                continue
            strobe = t0 + (search.time << 8)
            if chan == C0:
                fire, vernier = round_edge(strobe)
                events.append((pin, C0, vernier, ACT_STROBE, fire, (LANE_C0,), False))
                continue
            if chan == C1:
                fire, vernier = round_edge(strobe)
                events.append((pin, C1, vernier, ACT_STROBE, fire, (LANE_C1,), False))
                continue
            fixed = {E0: ((E1, ACT_LOW), (E0, ACT_HIGH)),
                     E1: ((E0, ACT_LOW), (E1, ACT_HIGH)),
                     E2: ((E0, ACT_LOW), (E2, ACT_HIGH)),
                     E3: ((E1, ACT_HIGH), (E3, ACT_OFF))}[chan]
            for (edge_chan, action), time in zip(fixed, (0, cal.nom_drive)):
                fire, vernier = round_edge(t0 + (time << 8))
                events.append((pin, edge_chan, vernier, action, fire, None, False))
            fire, vernier = round_edge(strobe + (self.deskew[pin][C0] << 8))
            events.append((pin, C0, vernier, ACT_STROBE, fire, (LANE_C0,), False))
        self.entries[c + ENTRY_LAT] = ("cal", vector, step, events)

    def decide(self, c, errors):
        cal = self.cal
        step = cal.next_decision
        cal.next_decision += 1
        chan = CAL_PHASE_CHANNEL[step // CAL_STEPS]
        for pin in range(PINS):
            search = cal.search[pin]
            if search is None or search.done:
                continue
            outcome = search.decide(cal.counts.pop((pin, step), 0), cal.samples)
            if outcome is None:
                continue
            if outcome[0] == "not_found":
                status = CAL_NOT_FOUND
                errors.append((ERR_CAL_NOT_FOUND, pin, chan, 0, 0))
            else:
                deskew = deskew_of(chan, search.nominal, outcome[1])
                if -256 <= deskew <= 255:
                    status = CAL_WRITTEN
                    self.at(c + 1, lambda _, p=pin, ch=chan, v=deskew:
                            self.deskew[p].__setitem__(ch, v))
                else:
                    status = CAL_RANGE
                    errors.append((ERR_CAL_RANGE, pin, chan, 0, 0))
            self.at(c + 1, lambda _, p=pin, ch=chan, v=status:
                    self.cal_status[p].__setitem__(ch, v))

    # ------------------------------------------------------------------
    # APB completion cycles
    # ------------------------------------------------------------------
    def ready_from(self, cycle):
        """First cycle at or after cycle in which PREADY can be high."""
        while self.in_reset(cycle):
            pos = bisect.bisect_right(self.window_starts, cycle) - 1
            cycle = self.windows[pos][1] + 1
        return cycle

    def apb_timing(self):
        previous = -1
        for number, item in enumerate(self.case_apb):
            setup = max(item.cycle, previous + 1)
            earliest = self.ready_from(setup + 1)
            target = self.decode(item.addr)
            register = target is None or target[0] != "timing"
            text = (f"{'W' if item.write else 'R'} 0x{item.addr:04x}"
                    + (f" 0x{item.data:08x} {item.strb}" if item.write else ""))
            if number >= len(self.log_apb):
                self.out.missing_apb.append((earliest, text))
                previous = earliest
                continue
            done = self.log_apb[number]
            expect = self.out.apb[number]
            expect.stimulus = text
            if (done.write, done.addr) != (item.write, item.addr & 0xFFFF) or (
                    item.write and (done.wdata, done.strb) != (item.data & WORD_MASK, item.strb)):
                expect.stimulus = "mismatch " + text
            if register:
                expect.cycle = earliest
            else:
                expect.earliest = earliest
            previous = done.cycle


def predict(case, log):
    """Predictions of both instances, {instance: Prediction}."""
    return {index: Instance(index, case, log).run() for index in range(2)}
