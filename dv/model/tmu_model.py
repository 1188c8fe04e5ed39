# ============================================================================
# tmu_model.py : transaction-level reference model of tmu_top
# ============================================================================

from bisect import bisect_right
from dataclasses import dataclass, field

from tmu_case import NUM_LINES, Command, irq_mismatches, parse_number, split_records
from tmu_macro import INFINITY, Macro, decode_word
import tmu_records as rec

# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
REG_ID = 0x000
REG_CTRL = 0x004
REG_CMD = 0x008
REG_STATUS = 0x00C
REG_IRQ_EN = 0x010
REG_IRQ_STATUS = 0x014
REG_ERR_INFO = 0x018
REG_ERR_FLAGS = 0x01C
REG_MISSED_TRIG = 0x020
REG_PERIOD_FS = 0x024
REG_TAP_NOMINAL = 0x028
REG_CAL_HITS = 0x02C
REG_JOBS_DONE = 0x030
REG_JOB_CTRL = 0x040
REG_JOB_START = 0x044
REG_JOB_STOP = 0x048
REG_JOB_REPS = 0x04C
REG_JOB_TIMEOUT = 0x050

ID_VALUE = 0x544D5501
PERIOD_FS_RESET = 2_777_778
TAP_NOMINAL_RESET = 66_437

STAGED_MASKS = {
    REG_CTRL: 0x3,
    REG_IRQ_EN: 0x3F,
    REG_PERIOD_FS: 0xFFFFFFFF,
    REG_TAP_NOMINAL: 0x3FFFF,
    REG_JOB_CTRL: 0x00FF3F37,
    REG_JOB_START: 0xF1F,
    REG_JOB_STOP: 0xF1F,
    REG_JOB_REPS: 0xFFFFFFFF,
    REG_JOB_TIMEOUT: 0xFFFFFFFF,
}
MAPPED = set(STAGED_MASKS) | {REG_ID, REG_CMD, REG_STATUS, REG_IRQ_STATUS, REG_ERR_INFO,
                              REG_ERR_FLAGS, REG_MISSED_TRIG, REG_CAL_HITS, REG_JOBS_DONE}

CMD_PUSH = 1 << 0
CMD_ABORT = 1 << 1
CMD_FLUSH = 1 << 2
CMD_CAL_START = 1 << 3
CMD_CAL_STOP = 1 << 4
CMD_CAL_SWAP = 1 << 5

IRQ_JOB_DONE = 1 << 0
IRQ_JOB_ERR = 1 << 1
IRQ_MEAS_ERR = 1 << 2
IRQ_APB_ERR = 1 << 3
IRQ_MISSED = 1 << 4
IRQ_CAL_DONE = 1 << 5

QUEUE_DEPTH = 8

# ----------------------------------------------------------------------------
# Cycle choices where the specification leaves a latency open
# ----------------------------------------------------------------------------
# Cases keep every edge several clocks away from these, so the predicted
# records do not depend on them. Warnings report any edge that comes close.
PUSH_TO_LEAVE = 2
SETTLE_CYCLES = 4
TRIG_TO_ARM = 2
CAPTURE_SEEN = 1
GUARD_CYCLES = 4
JOB_GAP = 2
RESET_TO_READY = 4
PREADY_AFTER_RELEASE = 3
CAL_CLEAR_CYCLES = 128
CAL_PASS_CYCLES = 300
CAL_REPORT_CYCLES = 3 * 260 + 20
CAL_REPORT_BEATS = 3 * 257
CAL_PASS_LIMIT = 1000
CAL_EDGE_MARGIN = 50
PS_WINDOW_BEFORE = 4
PS_WINDOW_AFTER = 8
PS_SYNC_TO_MAIN = 3
MAIN_RESET_COARSE = 10
PAIR_OFFSETS = (0, 1, -1, 2)
RESET_SEND_MARGIN = 100
NEAR = 2

# An ended job whose stream did not stall sends its end token within this
# many clocks, so STATUS.BUSY reads zero from one clock later.
TOKEN_LEAVE = 9
REG_STATE_LIMIT = 4096

# A statistics record reaches the stream some clocks after its result, and
# a calibration record some clocks after the stream is free. When the two
# meet at the stream within this many clocks, their order is left open and
# the model warns.
STREAM_MARGIN = 64

# Beats of statistics records that may enter the output buffer past a
# waiting calibration record before it is due, and the beats of other
# records that the stream can accept while it waits (section 11.1).
OUT_BUFFER_BEATS = 32
CAL_WAIT_BEATS = 32
CAL_READY_FIRST = 12
SUMMARY_RECORD_BEATS = 9
HISTOGRAM_RECORD_BEATS = 17
CAL_WAIT_LIMIT = OUT_BUFFER_BEATS + CAL_WAIT_BEATS - 1 + SUMMARY_RECORD_BEATS + HISTOGRAM_RECORD_BEATS
CAL_WAIT_LIMIT_FIRST = CAL_WAIT_LIMIT + CAL_READY_FIRST
# The design offers the next line's header a few clocks after the previous
# record's last beat has entered the buffer, and statistics beats that enter
# in those clocks are not counted against the limit.
CAL_READY_NEXT = 3


@dataclass
class EdgeSelect:
    pin: int
    comparator: int
    falling: int
    ordinal: int

    @property
    def channel(self):
        return 2 * self.pin + self.comparator

    @staticmethod
    def from_word(word):
        return EdgeSelect(word & 7, word >> 3 & 1, word >> 4 & 1, word >> 8 & 0xF)


@dataclass
class Job:
    mode: int
    trig_wait: int
    report: int
    hist_shift: int
    tag: int
    start: EdgeSelect
    stop: EdgeSelect
    reps: int
    lead: int
    timeout: int
    pushed: int = 0
    leave: int = 0
    phase: str = "queued"
    ready_cycle: int = 0
    arm_at: int = None
    rep: int = 0
    rep_arm: int = 0
    rep_retries: int = 0
    windows: list = field(default_factory=list)
    discard_at: int = None
    rearm_at: int = None
    table: object = None
    exact: bool = True
    stats: rec.Stats = field(default_factory=rec.Stats)
    end_cycle: int = None
    summary_index: int = None
    records: set = field(default_factory=set)

    @property
    def lines(self):
        return 3 if self.mode in (5, 6) else 2

    @property
    def together(self):
        return self.mode in (0, 1, 2)

    def source(self, line):
        if self.mode in (5, 6):
            invert = self.start.falling ^ (1 if line == 1 else 0)
            return ("pin", self.start.channel, invert)
        edge = self.start if line == 0 else self.stop
        return ("pin", edge.channel, edge.falling)

    def ordinal(self, line):
        if line == 0:
            return self.start.ordinal
        return 1 if self.mode in (5, 6) else self.stop.ordinal


@dataclass
class LineState:
    state: str = "idle"
    count_start: int = 0
    counted: int = 0
    settle_end: int = 0
    exempt: bool = False
    release: int = None
    capture: int = None
    seen: int = None
    count: int = 0
    nonmono: bool = False
    overrun: bool = False
    edge_time: int = None


@dataclass
class StatsEvent:
    """Register effect of a result that the statistics unit takes."""
    lower: int
    irq: int
    done: int = 0
    error: int = 0
    record: int = None
    job: Job = None
    flags: int = 0


# Register state that statistics events change, as a tuple
REG_IRQ = 0
REG_INFO = 1
REG_DONE = 2
REG_LANDED = 3
REG_FLAGS = 4


def error_info(code, edge, tag, rep):
    return code | (edge & 3) << 4 | (tag & 0xFF) << 8 | (rep & 0xFFFF) << 16


def land(state, event):
    irq, info, done, landed, flags = state
    if event.error and info & 0xF == 0:
        info = event.error
    return (irq | event.irq, info, done + event.done, landed + 1, flags | event.flags)


@dataclass
class Table:
    kind: str
    centers: list = None
    exact: bool = True


@dataclass
class Calibration:
    state: str = "idle"
    begin: int = 0
    hits: int = 0
    last: int = 0
    exact: bool = True
    paused: bool = False
    done_at: int = 0
    finish_at: int = 0
    report: bool = False
    stalled_since: int = None
    hold_left: int = None
    table: Table = None


class Model:
    def __init__(self, case, out, drops=None):
        self.case = case
        self.macro = Macro(case, out)
        self.period = case.period
        self.coarse_w = case.coarse_w
        self.hits_log2 = case.hits_log2
        self.records = []
        self.cal_waiting = []
        self.cal_passed = (0, 0)
        self.pass_log = []
        self.port_free = (0, 0)
        self.tready_steps = [(0, 1)]
        self.warnings = []
        self.violations = []
        self.read_values = {}
        self.irq_values = {}
        self.read_choices = {}
        self.irq_choices = {}
        self.now = 0
        self.reading = None
        self.stalls = []
        self.stall_since = None

        # Stream cycles of the run, when there is one, bound the statistics
        # events, and its reads and irq samples tell which order was taken.
        self.first_beats = None
        self.last_beats = None
        self.observed = {}
        if out is not None and (out.done is not None or out.beats):
            seen, _ = split_records(out.beats)
            self.first_beats = [record[0][0] for record in seen]
            self.last_beats = [record[-1][0] for record in seen]
            reads = [index for index, command in enumerate(case.commands) if command.kind in ("read", "read_err")]
            for index, read in zip(reads, out.reads):
                command = case.commands[index]
                if command.kind == "read":
                    self.observed[index] = (read[2], parse_number(command.args[2]))
            irq_seen = irq_mismatches(out)
            for index, command in enumerate(case.commands):
                if command.kind == "irq":
                    value = irq_seen.get(command.line_no, (parse_number(command.args[0]),))[0]
                    self.observed[index] = (value, 1)
        # A TREADY hold drops in the cycle that the run logged, or without a
        # run at the model's estimate in `drops`
        self.holds = []
        self.hold_drops = dict(drops or {})
        self.observed_holds = out.holds if self.first_beats is not None else None
        self.tready = 1
        self.tready_zero_since = 0
        self.ps_windows = [(0, 8 + PS_SYNC_TO_MAIN + PS_WINDOW_AFTER)]
        self.read_cycles = {}
        self.access_cycles = {}
        self.capture_seen = {}
        self.guards = []
        self.sources = [[(0, None)] for _ in range(NUM_LINES)]
        self.sample_cache = {}
        self.reset_state(0, 8)

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------
    def reset_state(self, cycle, release):
        self.release = release
        self.ready = release + RESET_TO_READY
        self.regs = {address: 0 for address in STAGED_MASKS}
        self.regs[REG_PERIOD_FS] = PERIOD_FS_RESET
        self.regs[REG_TAP_NOMINAL] = TAP_NOMINAL_RESET
        self.missed = 0
        self.events = []
        self.event_base = 0
        self.nominal = (0, 0, 0, 0, 0)
        self.reg_states = {self.nominal}
        self.advanced_at = cycle
        self.queue = []
        self.job = None
        self.abort_at = None
        self.job_free = self.ready
        self.lines = [LineState() for _ in range(NUM_LINES)]
        self.active = Table("linear")
        self.standby = Table("linear")
        self.cal = Calibration()
        self.finished = None
        self.hits_held = 0
        self.clear_until = release + 2 + CAL_CLEAR_CYCLES
        self.last_done = None
        self.last_report = False
        self.pass_limit = None
        self.swap_request = False
        self.held_from = 0
        self.held_until = -1
        self.cal_waiting = []
        self.cal_passed = (0, 0)
        self.port_free = (release + 1, release + 1)
        for line in range(NUM_LINES):
            self.sources[line].append((cycle, None))
        self.sample_cache.clear()

    def main_reset(self, cycle, length):
        # Calibration records that have not started by the reset are lost
        # with the rest of the calibration state.
        self.stream_order(cycle)
        if self.tready:
            keep = [r for r in self.records if r.produced < cycle - RESET_SEND_MARGIN]
            if any(cycle - RESET_SEND_MARGIN <= r.produced < cycle for r in self.records):
                self.warn(cycle, "record produced shortly before a main reset may or may not be sent")
        else:
            keep = [r for r in self.records if r.produced < self.tready_zero_since]
        self.records = keep
        self.reset_state(cycle, cycle + length)
        self.ps_windows.append((cycle, cycle + length + PREADY_AFTER_RELEASE + MAIN_RESET_COARSE))

    def in_reset(self, cycle):
        return cycle <= self.release + 1

    def warn(self, cycle, text):
        self.warnings.append(f"cycle {cycle}: {text}")

    # ------------------------------------------------------------------------
    # Command timing
    # ------------------------------------------------------------------------
    def schedule(self):
        events = []
        cursor = 0
        ready = 8 + PREADY_AFTER_RELEASE
        for index, command in enumerate(self.case.commands):
            cycle = max(command.at, cursor)
            if command.kind in ("write", "write_err", "write_strb", "read", "read_err"):
                # Setup phase in `cycle`, access phase extended until PREADY rises
                access = max(cycle + 1, ready)
                events.append((access, index, command))
                self.access_cycles[index] = access
                if command.kind in ("read", "read_err"):
                    self.read_cycles[index] = access
                cursor = access + 1
            elif command.kind == "reset":
                length = parse_number(command.args[1])
                if command.args[0] == "main":
                    ready = max(ready, cycle + length + PREADY_AFTER_RELEASE)
                events.append((cycle, index, command))
                cursor = cycle
            else:
                events.append((cycle, index, command))
                cursor = cycle

        # A hold keeps TREADY high until its record has `left` beats not yet
        # accepted, and TREADY is low from the next cycle
        tready = [(cycle, index, command) for cycle, index, command in events if command.kind == "tready"]
        for position, (cycle, index, command) in enumerate(tready):
            if command.args[0] != "hold":
                continue
            following = tready[position + 1][0] if position + 1 < len(tready) else INFINITY
            drop = self.hold_drop(index, cycle, following)
            kind, mode, left = (parse_number(word) for word in command.args[1:4])
            self.holds.append((index, cycle, drop, kind, mode, left))
            if drop < following:
                args = ["0", "hold", str(left if kind == rec.REC_CAL else 0)]
                events.append((drop, index, Command(drop, "tready", args, command.line_no)))
        events.sort(key=lambda e: (e[0], e[1]))
        return events

    def hold_drop(self, index, cycle, following):
        if self.observed_holds is None:
            return self.hold_drops.get(index, INFINITY)
        return next((drop for drop in self.observed_holds if cycle < drop < following), INFINITY)

    def hold_pending(self, cycle):
        """True when a hold on a calibration record is set and has not yet dropped TREADY."""
        return any(kind == rec.REC_CAL and start <= cycle < drop < INFINITY
                   for _, start, drop, kind, _, _ in self.holds)

    def estimated_drops(self):
        """Drop cycle of every hold where the model's own stream leaves its record."""
        drops = {}
        for index, start, _, kind, mode, left in self.holds:
            for record in self.records:
                header = record.beats[0]
                if record.start is None or record.start < start:
                    continue
                if header >> 60 == kind and header >> 56 & 0xF == mode:
                    drops[index] = self.accepted(record.start, max(1, len(record.beats) - left), True)
                    break
        return drops

    # ------------------------------------------------------------------------
    # Top loop
    # ------------------------------------------------------------------------
    def run(self):
        self.commands = self.schedule()
        self.tready_steps = self.tready_timeline()
        self.command_index = 0
        cycle = 0
        end = self.case.end
        while cycle <= end:
            self.step(cycle)
            cycle = self.next_cycle(cycle)
        self.stream_order(INFINITY)
        return self.records

    def step(self, cycle):
        self.now = cycle
        while self.command_index < len(self.commands) and self.commands[self.command_index][0] <= cycle:
            _, index, command = self.commands[self.command_index]
            self.command_index += 1
            self.apply(cycle, index, command)
        if self.in_reset(cycle):
            return
        self.cal_update(cycle)
        self.swap_at_boundary(cycle)
        self.job_leave(cycle)
        abort = self.abort_at == cycle
        if abort:
            self.abort_at = None
        if self.job is not None and self.job.phase != "done":
            self.job_step(cycle, abort)

    def next_cycle(self, cycle):
        following = cycle + 1
        target = INFINITY
        if self.command_index < len(self.commands):
            target = self.commands[self.command_index][0]
        if self.in_reset(following) or self.abort_at is not None:
            return following
        if self.swap_request or self.finished is not None:
            return following
        if self.queue and (self.job is None or self.job.phase == "done"):
            return max(following, min(target, self.job_free, self.queue[0].pushed + PUSH_TO_LEAVE))
        if self.cal.state == "collect":
            if cycle >= self.held_until or cycle < self.held_from:
                target = min(target, self.cal.last + (1 << self.hits_log2) - self.cal.hits)
            else:
                target = min(target, self.held_until)
        if self.cal.state == "pass" and self.cal.stalled_since is None:
            target = min(target, self.cal.finish_at)
        job = self.job
        if job is not None and job.phase != "done":
            if job.phase == "settle":
                return following
            if job.phase == "ready":
                target = min(target, job.leave + job.timeout)
                if job.arm_at is not None:
                    target = min(target, job.arm_at)
            if job.phase == "rep":
                if job.discard_at is not None or job.rearm_at is not None:
                    return following
                target = min(target, job.rep_arm + job.timeout)
                for line in range(job.lines):
                    wake = self.line_wake(job, line, cycle)
                    if wake <= following:
                        return following
                    target = min(target, wake)
        return max(following, target)

    def line_wake(self, job, line, cycle):
        state = self.lines[line]
        if state.state == "settle":
            return cycle + 1
        # A line with nothing left to count releases in the cycle after its
        # arm when its level is low, whether or not its source changes soon.
        if state.state == "count" and state.counted >= job.ordinal(line) - 1:
            return cycle + 1
        if any(own == line and cycle < release + GUARD_CYCLES + NEAR for own, release in job.windows):
            return cycle + 1
        if state.state == "captured" and cycle < state.seen + 1:
            return cycle + 1
        if state.state == "captured" and job.together and line == 1:
            if self.lines[0].capture is None:
                return state.capture + job.lead + CAPTURE_SEEN + 1
        if state.state in ("captured", "idle"):
            return INFINITY
        margin = abs(self.macro.offset) + abs(self.macro.skew) + self.macro.window + self.period
        source = job.source(line)
        change = self.macro.next_change(source, (cycle - 2) * self.period - margin)
        if change >= INFINITY:
            return INFINITY
        return (change - margin) // self.period - 2

    # ------------------------------------------------------------------------
    # Command effects
    # ------------------------------------------------------------------------
    def apply(self, cycle, index, command):
        kind = command.kind
        args = command.args
        if kind == "reset":
            if args[0] == "main":
                self.main_reset(cycle, parse_number(args[1]))
            else:
                # A is the edge after the assertion and R the third edge after
                # the release, where the reset synchronizer output rises.
                length = parse_number(args[1])
                first = cycle + 1
                last = cycle + length + PS_SYNC_TO_MAIN
                self.ps_windows.append((first - PS_WINDOW_BEFORE, last + PS_WINDOW_AFTER))
            return
        if kind == "tready":
            value = 0 if args[0] == "0" else 1
            # Only a hold on a calibration record tells the pass how much is left
            left = parse_number(args[2]) if len(args) == 3 and args[1] == "hold" else 0
            self.cal_stall(cycle, value, left or None)
            if self.tready and not value:
                self.tready_zero_since = cycle
            self.tready = value
            if args[0] != "1" and self.stall_since is None:
                self.stall_since = cycle
            elif args[0] == "1" and self.stall_since is not None:
                self.stalls.append((self.stall_since, cycle))
                self.stall_since = None
            return
        if kind == "irq":
            self.advance(cycle)
            enable = self.regs[REG_IRQ_EN]
            self.irq_values[index] = int(bool(self.nominal[REG_IRQ] & enable))
            self.irq_choices[index] = {int(bool(state[REG_IRQ] & enable)) for state in self.reg_states}
            self.observe(index, lambda state: int(bool(state[REG_IRQ] & enable)))
            return
        if kind == "trigger":
            self.trigger(cycle)
            return
        address = parse_number(args[0])
        if kind in ("read", "read_err"):
            self.reading = index
            self.read_values[index], self.read_choices[index] = self.apb_read(cycle, address)
            return
        data = parse_number(args[1])
        strobe = parse_number(args[2]) if kind == "write_strb" else 0xF
        self.apb_write(cycle, address, data, strobe)

    def address_ok(self, address):
        return address % 4 == 0 and address in MAPPED

    def apb_error(self):
        self.record_error(rec.ERR_BAD_ADDR, 0, 0, 0, IRQ_APB_ERR)

    def apb_read(self, cycle, address):
        """Value for the case and every value the specification allows, None on an error."""
        value = self.register(cycle, address)
        if isinstance(value, tuple):
            return value
        return value, None if value is None else {value}

    def register(self, cycle, address):
        if not self.address_ok(address):
            self.apb_error()
            return None
        if address == REG_ID:
            return ID_VALUE
        if address == REG_CMD:
            return 0
        if address == REG_STATUS:
            return self.status(cycle)
        if address in (REG_IRQ_STATUS, REG_ERR_INFO, REG_JOBS_DONE, REG_ERR_FLAGS):
            self.advance(cycle)
            field = {REG_IRQ_STATUS: REG_IRQ, REG_ERR_INFO: REG_INFO, REG_JOBS_DONE: REG_DONE,
                     REG_ERR_FLAGS: REG_FLAGS}[address]
            choices = {state[field] & 0xFFFFFFFF for state in self.reg_states}
            self.observe(self.reading, lambda state: state[field] & 0xFFFFFFFF)
            return self.nominal[field] & 0xFFFFFFFF, choices
        if address == REG_MISSED_TRIG:
            return self.missed
        if address == REG_CAL_HITS:
            return self.cal.hits if self.cal.state == "collect" else self.hits_held
        return self.regs[address]

    def busy_free_until(self, job):
        """First read cycle from which BUSY of an ended job must read zero."""
        if self.first_beats is None:
            return job.end_cycle + 2
        summary = self.beat_cycle(self.first_beats, job.summary_index)
        if self.stream_clear(job):
            return min(job.end_cycle + TOKEN_LEAVE + 1, summary)
        return summary

    def stream_clear(self, job):
        """True when the stream neither stalled nor held other records while the job ran."""
        last = job.end_cycle + TOKEN_LEAVE + 1
        stalls = self.stalls + ([(self.stall_since, INFINITY)] if self.stall_since is not None else [])
        if any(begin <= last and end >= job.leave - 1 for begin, end in stalls):
            return False
        # Records leave in order, so only the latest ones can still be in flight
        index = job.summary_index - 1
        while index >= 0 and self.beat_cycle(self.last_beats, index) >= job.leave:
            if index not in job.records:
                return False
            index -= 1
        return True

    @staticmethod
    def beat_cycle(cycles, index):
        if index is None or index >= len(cycles):
            return INFINITY
        return cycles[index]

    def status(self, cycle):
        job = self.job
        busy = job is not None and job.phase != "done"
        # BUSY of an ended job reads one in E+1 and zero once its end token
        # has left the sequencer, which the model can bound but not place.
        loose = False
        if job is not None and job.phase == "done" and job.end_cycle is not None:
            if cycle <= job.end_cycle + 1:
                busy = True
            else:
                loose = cycle < self.busy_free_until(job)
        wait = job is not None and job.phase == "ready" and job.arm_at is None
        level = len(self.queue)
        value = int(busy) | int(wait) << 1 | level << 2 | int(level == QUEUE_DEPTH) << 6
        # A start kept through a histogram clear begins its collection when
        # the clear ends
        collecting = self.cal.state == "collect" and cycle >= self.cal.begin
        value |= int(collecting) << 7
        value |= int(collecting and self.held_from <= cycle < self.held_until) << 8
        value |= int(self.cal.state == "pass") << 9
        value |= int(self.swap_request or self.finished is not None) << 10
        value |= int(self.active.kind == "cal") << 11
        return value, {value, value | 1} if loose else {value}

    def apb_write(self, cycle, address, data, strobe):
        if not self.address_ok(address):
            self.apb_error()
            return
        lanes = 0
        for lane in range(4):
            if strobe >> lane & 1:
                lanes |= 0xFF << (8 * lane)
        if address in STAGED_MASKS:
            old = self.regs[address]
            self.regs[address] = ((old & ~lanes) | (data & lanes)) & STAGED_MASKS[address]
        elif address == REG_CMD:
            self.command(cycle, data & lanes)
        elif address == REG_IRQ_STATUS:
            self.advance(cycle)
            self.update(lambda state: (state[REG_IRQ] & ~(data & lanes),) + state[1:])
        elif address == REG_ERR_INFO:
            self.advance(cycle)
            self.update(lambda state: (state[REG_IRQ], 0) + state[2:])
        elif address == REG_ERR_FLAGS:
            self.advance(cycle)
            self.update(lambda state: state[:REG_FLAGS] + (state[REG_FLAGS] & ~(data & lanes),))
        elif address == REG_MISSED_TRIG:
            self.missed = 0

    def record_error(self, code, edge, tag, rep, irq):
        """An error recorded in the current cycle."""
        self.raise_now(StatsEvent(0, irq, error=error_info(code, edge, tag, rep), flags=1 << code))

    def raise_now(self, event):
        self.advance(self.now)
        def take(state):
            taken = land(state, event)
            return taken[:REG_LANDED] + state[REG_LANDED:REG_LANDED + 1] + taken[REG_LANDED + 1:]
        self.update(take)

    # ------------------------------------------------------------------------
    # Statistics events
    # ------------------------------------------------------------------------
    # JOB_DONE, JOB_ERR, MEAS_ERR, JOBS_DONE, ERR_INFO and the ERR_FLAGS bits
    # of job and measurement errors change when the statistics unit takes a
    # result, in result order, in a cycle after the result that is known only
    # to lie before the first beat of its record.
    # The model keeps every register state that some order of these events
    # and the other register actions gives. A read of the case takes the
    # state of the earliest events, and the checker accepts any state.
    def post_event(self, cycle, irq, done=0, error=0, record=None, job=None, flags=0):
        self.events.append(StatsEvent(cycle + 1, irq, done, error, record, job, flags))

    def deadline(self, event):
        """First cycle whose read must see the event."""
        if self.first_beats is None:
            return event.lower + 1
        index = event.record if event.record is not None else event.job.summary_index
        return self.beat_cycle(self.first_beats, index)

    def advance(self, cycle):
        """Lands the events that can or must come before the actions of `cycle`."""
        if cycle <= self.advanced_at:
            return
        self.advanced_at = cycle
        base = self.event_base
        events = self.events
        can = 0
        while can < len(events) and events[can].lower <= cycle - 1:
            can += 1
        must = 0
        for index, event in enumerate(events):
            if self.deadline(event) <= cycle:
                must = index + 1
        if must > can:
            event = events[must - 1]
            record = event.record if event.record is not None else event.job.summary_index
            self.violations.append(f"cycle {cycle}: the first beat of record {record} comes before"
                                   f" its result can reach the statistics unit")
            can = must

        def moves(state):
            done = state[REG_LANDED] - base
            for count in range(max(done, must), max(done, can) + 1):
                for event in events[done:count]:
                    state = land(state, event)
                yield state
                done = count

        states = set()
        for state in self.reg_states:
            states.update(moves(state))
        if len(states) > REG_STATE_LIMIT:
            raise RuntimeError(f"cycle {cycle}: more than {REG_STATE_LIMIT} register states")
        nominal = self.nominal
        for event in events[nominal[REG_LANDED] - base:can]:
            nominal = land(nominal, event)
        self.nominal = nominal
        self.reg_states = states

        # Drop the events that every state has taken
        taken = min(state[REG_LANDED] for state in states | {nominal}) - base
        if taken:
            self.events = events[taken:]
            self.event_base = base + taken

    def observe(self, index, value):
        """Keeps the states that give the value the run saw, when there are any."""
        if index not in self.observed:
            return
        seen, mask = self.observed[index]
        states = {state for state in self.reg_states if value(state) & mask == seen & mask}
        if states:
            self.reg_states = states

    def update(self, change):
        self.nominal = change(self.nominal)
        self.reg_states = {change(state) for state in self.reg_states}

    def command(self, cycle, bits):
        pushed = None
        if bits & CMD_PUSH:
            pushed = self.staged_job(cycle)
            if pushed is None:
                return
        if bits & CMD_ABORT:
            # Acts in the cycle after the access phase, on whichever job runs then
            self.abort_at = cycle + 1
        if bits & CMD_FLUSH:
            self.queue = []
        if pushed is not None:
            self.queue.append(pushed)
        # A stop written with a start clears first, so the new collection
        # begins after the clear.
        if bits & CMD_CAL_STOP:
            self.cal_stop(cycle)
        if bits & CMD_CAL_START:
            self.cal_start(cycle)
        if bits & CMD_CAL_SWAP:
            self.cal_swap(cycle)

    def staged_job(self, cycle):
        """The staged descriptor as a job, or None when the push is refused."""
        regs = self.regs
        control = regs[REG_JOB_CTRL]
        job = Job(mode=control & 7, trig_wait=control >> 4 & 1, report=control >> 5 & 1,
                  hist_shift=control >> 8 & 0x3F, tag=control >> 16 & 0xFF,
                  start=EdgeSelect.from_word(regs[REG_JOB_START]),
                  stop=EdgeSelect.from_word(regs[REG_JOB_STOP]),
                  reps=regs[REG_JOB_REPS] & 0xFFFF, lead=regs[REG_JOB_REPS] >> 16,
                  timeout=regs[REG_JOB_TIMEOUT], pushed=cycle)
        if len(self.queue) >= QUEUE_DEPTH:
            self.record_error(rec.ERR_QUEUE_FULL, 0, job.tag, 0, IRQ_APB_ERR)
            return None
        invalid = (job.mode == 7 or job.reps == 0 or job.timeout == 0 or job.hist_shift > 47
                   or job.start.ordinal == 0 or (job.mode <= 4 and job.stop.ordinal == 0))
        if invalid:
            self.record_error(rec.ERR_BAD_DESC, 0, job.tag, 0, IRQ_APB_ERR)
            return None
        return job

    def trigger(self, cycle):
        if self.in_reset(cycle):
            return
        job = self.job
        if job is not None and job.phase == "ready" and job.arm_at is None:
            if cycle - job.ready_cycle < NEAR:
                self.warn(cycle, "trigger close to the end of settling")
            job.arm_at = cycle + TRIG_TO_ARM
            return
        if job is not None and job.phase == "settle" and job.leave + SETTLE_CYCLES + 1 - cycle <= NEAR:
            self.warn(cycle, "trigger close to the end of settling")
        self.missed = min(self.missed + 1, 0xFFFF)
        self.record_error(rec.ERR_MISSED_TRIGGER, 0, 0, 0, IRQ_MISSED)

    # ------------------------------------------------------------------------
    # Calibration
    # ------------------------------------------------------------------------
    def cal_start(self, cycle):
        if self.cal.state in ("collect", "pass"):
            return
        begin = max(cycle + 1, self.clear_until)
        # Oscillator words have no capture window, so the histogram does not
        # depend on the window setting of the case.
        self.cal = Calibration(state="collect", begin=begin, hits=0, last=begin,
                               exact=self.macro.osc_is_periodic(self.hits_log2))
        if begin - cycle > 1:
            self.warn(cycle, "CAL_START inside a histogram clear")

    def cal_stop(self, cycle):
        if self.cal.state == "pass":
            return
        self.cal = Calibration()
        self.hits_held = 0
        self.clear_until = cycle + 1 + CAL_CLEAR_CYCLES

    def cal_swap(self, cycle):
        # Only a standby table written by a pass since the last main reset
        # can be exchanged, a pending exchange is not doubled, and a request
        # during a pass is ignored.
        if self.cal_edge_near(cycle):
            self.warn(cycle, "CAL_SWAP close to the end of a collection or of its pass")
        if self.cal.state == "pass":
            return
        if self.swap_request or self.finished is not None:
            return
        if self.standby.kind == "cal":
            self.swap_request = True

    def cal_edge_near(self, cycle):
        """True when the last hit or the end of a pass may lie on either side of `cycle`."""
        cal = self.cal
        if cal.state == "pass" and (cal.hold_left is not None or self.hold_pending(cycle)):
            return False
        if cal.state == "collect" and cycle >= cal.last and not self.held_from <= cycle < self.held_until:
            if cal.last + (1 << self.hits_log2) - cal.hits - cycle <= CAL_EDGE_MARGIN:
                return True
        done = self.last_done
        if done is None or not done - CAL_EDGE_MARGIN <= cycle <= self.pass_limit + NEAR:
            return False
        # A pass with records lasts at least as long as their beats
        if self.last_report and done + CAL_EDGE_MARGIN <= cycle <= done + CAL_REPORT_BEATS - CAL_EDGE_MARGIN:
            return False
        return True

    def cal_update(self, cycle):
        cal = self.cal
        if cal.state == "collect":
            if cycle > cal.last:
                overlap = max(0, min(cycle, self.held_until) - max(cal.last, self.held_from))
                free = cycle - cal.last - overlap
                if overlap and cal.hits:
                    cal.paused = True
                if free and cal.paused:
                    cal.exact = False
                cal.hits += free
                cal.last = cycle
            total = 1 << self.hits_log2
            if cal.hits >= total:
                cal.done_at = cycle - (cal.hits - total)
                cal.hits = total
                self.hits_held = total
                self.cal_pass(cycle)
        if (cal.state == "pass" and cycle >= cal.finish_at and cal.stalled_since is None
                and not self.hold_pending(cycle)):
            self.finished = cal.table
            self.cal = Calibration()
            self.raise_now(StatsEvent(0, IRQ_CAL_DONE))

    def cal_pass(self, cycle):
        cal = self.cal
        cal.state = "pass"
        report = self.regs[REG_CTRL] >> 1 & 1
        # An undisturbed calibration finishes within 2^H + 1,000 clocks of
        # CAL_START, so its pass within 1,000 clocks of the last hit. The
        # model takes the same bound for a collection that a job delayed.
        self.last_done = cal.done_at
        self.last_report = bool(report)
        self.pass_log.append((cal.done_at, bool(report)))
        self.pass_limit = cal.done_at + CAL_PASS_LIMIT
        centers = []
        for line in range(NUM_LINES):
            hits = self.macro.cal_histogram(line, self.hits_log2) if cal.exact else None
            table = rec.cal_table(hits, self.hits_log2) if hits is not None else None
            centers.append(table)
            if report:
                beats = [rec.header(rec.REC_CAL, line, 0, 0, 256)]
                kind = "exact"
                if hits is None:
                    beats += [0] * 256
                    kind = "cal_invariant"
                else:
                    beats += [k << 56 | int(hits[k]) << 32 | table[k] for k in range(256)]
                self.cal_waiting.append(rec.Record(beats, cycle, f"calibration line {line}, collection ended "
                                               f"in cycle {cal.done_at}", kind, line, self.hits_log2))
        cal.table = Table("cal", centers, cal.exact)
        cal.finish_at = cycle + (CAL_REPORT_CYCLES if report else CAL_PASS_CYCLES)
        cal.report = bool(report)
        if report and not self.tready:
            cal.stalled_since = cycle

    def cal_stall(self, cycle, ready, left=None):
        """Holds a pass with records while TREADY is held low.

        A calibration with records is finished only when its last beat has
        been accepted, so every cycle of a stall before the finish moves the
        finish and the pass bound later by one. A hold on one of the pass's
        records stops it with `left` beats of that record still to be
        accepted, wherever the model's own finish lies, and the pass then
        finishes no earlier than `left` clocks after the stream is ready.
        """
        cal = self.cal
        if cal.state != "pass" or not cal.report:
            return
        if not ready and cal.stalled_since is None and (cycle < cal.finish_at or left is not None):
            cal.stalled_since = cycle
            cal.hold_left = left
        elif ready and cal.stalled_since is not None:
            delay = cycle - cal.stalled_since
            cal.finish_at += delay
            self.pass_limit += delay
            if cal.hold_left is not None:
                cal.finish_at = max(cal.finish_at, cycle + cal.hold_left)
                self.pass_limit = max(self.pass_limit, cal.finish_at)
            cal.stalled_since = None
            cal.hold_left = None

    def swap_at_boundary(self, cycle):
        job = self.job
        if job is not None and job.phase != "done":
            return
        if self.finished is not None:
            self.standby = self.active
            self.active = self.finished
            self.finished = None
            self.swap_request = False
            if self.regs[REG_CTRL] & 1:
                self.cal_start(cycle)
        elif self.swap_request:
            self.active, self.standby = self.standby, self.active
            self.swap_request = False

    # ------------------------------------------------------------------------
    # Stream order
    # ------------------------------------------------------------------------
    # Records are placed on the stream in the order of section 11.1 of the
    # specification. A statistics record starts once the stream has taken
    # every earlier beat. A calibration record starts at the same point only
    # when no statistics record waits, so a stall that holds earlier beats
    # lets the statistics records that come ready during it go first, until
    # CAL_WAIT_BEATS of their beats have passed the calibration record. The
    # port is tracked as a pair of cycles, the first with random TREADY
    # taking every beat and the second with it taking none. The passed beats
    # are tracked as a pair too, those that surely count and those that may.
    def tready_timeline(self):
        steps = [(0, 1)]
        for cycle, _, command in self.commands:
            if command.kind == "tready":
                word = command.args[0]
                steps.append((cycle, 1 if word in ("1", "hold") else 0 if word == "0" else None))
        return steps

    def accepted(self, start, beats, hopeful):
        """Cycle after the last of `beats` beats offered from `start` is taken."""
        steps = self.tready_steps
        index = bisect_right([step[0] for step in steps], start) - 1
        cycle = start
        while beats:
            value = steps[index][1]
            until = steps[index + 1][0] if index + 1 < len(steps) else INFINITY
            if value is None:
                value = int(hopeful)
            if value:
                take = min(beats, until - cycle)
                cycle += take
                beats -= take
            else:
                cycle = until
            if cycle >= INFINITY:
                return INFINITY
            index += 1
        return cycle

    def send(self, record, start):
        """Appends a record that starts at `start` and moves the port on. Returns its index."""
        beats = len(record.beats)
        self.port_free = (self.accepted(start[0], beats, True), self.accepted(start[1], beats, False))
        record.start = start[0]
        self.records.append(record)
        return len(self.records) - 1

    def add_stats(self, record, cycle):
        self.stream_order(cycle, stats=True)
        start = (max(self.port_free[0], cycle), max(self.port_free[1], cycle))
        index = self.send(record, start)
        self.count_passing(record, cycle, start)
        return index

    def count_passing(self, record, cycle, start):
        """Counts the beats of a statistics record sent while a calibration record waits."""
        if not self.cal_waiting:
            return
        head = self.cal_waiting[0]
        beats = len(record.beats)
        low, high = self.cal_passed
        if head.line:
            # Every record sent after the previous line's record entered the
            # buffer after it, except in the few clocks before the header
            high += beats
            low = max(0, high - CAL_READY_NEXT)
        else:
            ready = head.produced
            if cycle > ready + CAL_READY_FIRST + STREAM_MARGIN:
                low += beats
                high += beats
            elif cycle + STREAM_MARGIN >= ready or start[1] > ready:
                high += beats
        self.cal_passed = (low, high)

    def stream_order(self, cycle, stats=False):
        """Starts the waiting calibration records that the stream takes before `cycle`.

        With `stats`, a statistics record comes ready in `cycle` and goes
        ahead of every calibration record that has not started by then,
        unless enough statistics beats have passed that record already.
        """
        while self.cal_waiting:
            record = self.cal_waiting[0]
            start = (max(self.port_free[0], record.produced), max(self.port_free[1], record.produced))
            low, high = self.cal_passed
            if stats and low < CAL_WAIT_BEATS and start[1] + STREAM_MARGIN >= cycle:
                if high >= CAL_WAIT_BEATS:
                    self.warn(cycle, "calibration record may be due when a statistics record comes ready")
                elif cycle + STREAM_MARGIN >= start[0]:
                    self.warn(cycle, "statistics record and calibration record meet at the stream")
                return
            if not stats and start[1] > cycle:
                return
            self.cal_waiting.pop(0)
            self.cal_passed = (0, 0)
            self.send(record, start)

    # ------------------------------------------------------------------------
    # Jobs
    # ------------------------------------------------------------------------
    def job_leave(self, cycle):
        if not self.queue or cycle < self.job_free:
            return
        if self.job is not None and self.job.phase != "done":
            return
        if self.swap_request or self.finished is not None:
            return
        job = self.queue[0]
        if cycle < job.pushed + PUSH_TO_LEAVE:
            return
        if self.cal_edge_near(cycle):
            self.warn(cycle, "job leaves close to the end of a collection or of its pass")
        self.queue.pop(0)
        self.job = job
        job.leave = cycle
        job.phase = "settle"
        job.table = self.active
        self.held_from = cycle
        self.held_until = INFINITY
        for line in range(NUM_LINES):
            self.lines[line] = LineState()
            source = job.source(line) if line < job.lines else None
            self.sources[line].append((cycle + 1, source))
        self.sample_cache.clear()

    def source_at(self, line, cycle):
        source = None
        for begin, value in self.sources[line]:
            if begin <= cycle:
                source = value
            else:
                break
        return source

    def seen(self, line, cycle):
        """Level of a line as the block sees it in `cycle` (sampled at edge cycle-1)."""
        edge = cycle - 1
        key = (line, edge)
        value = self.sample_cache.get(key)
        if value is None:
            value = self.macro.sample_main(line, edge, self.source_at(line, edge - 1))
            self.sample_cache[key] = value
        return value

    def rise_seen(self, line, cycle):
        return self.seen(line, cycle) and not self.seen(line, cycle - 1)

    def seen_ps(self, line, cycle):
        """Phase-shifted level in phase-shifted cycle `cycle` (sampled at edge cycle-1)."""
        edge = cycle - 1
        key = ("ps", line, edge)
        value = self.sample_cache.get(key)
        if value is None:
            value = self.macro.sample_ps(line, edge, self.source_at(line, edge))
            self.sample_cache[key] = value
        return value

    def rise_seen_ps(self, line, cycle):
        return self.seen_ps(line, cycle) and not self.seen_ps(line, cycle - 1)

    def stamp_position(self, line, cap, fine):
        """Main rise cycle of a captured edge, its corrected position and a coarse flag."""
        seen = cap.capture + CAPTURE_SEEN
        main = next((c for c in (seen - 1, seen, seen + 1) if self.rise_seen(line, c)), None)
        if main is None:
            return seen, seen, True
        paired = next((main - o for o in PAIR_OFFSETS if self.rise_seen_ps(line, main - o)), None)
        if paired is None or main - paired not in (0, 1):
            return main, main, True
        offset = main - paired
        if fine < 1 << 15:
            slip = offset
        elif fine >= 7 << 13:
            slip = offset - 1
        else:
            slip = 0
        return main, main - slip, False

    # ------------------------------------------------------------------------
    # Repetitions and attempts
    # ------------------------------------------------------------------------
    def arm_rep(self, job, cycle):
        job.phase = "rep"
        job.rep += 1
        job.rep_arm = cycle
        job.rep_retries = 0
        self.arm_attempt(job, cycle)

    def arm_attempt(self, job, cycle):
        """Lines armed directly by a repetition or by its retry, counting from `cycle`."""
        job.windows = []
        job.discard_at = None
        job.rearm_at = None
        for line in range(NUM_LINES):
            self.lines[line] = LineState()
        self.arm_line(job, 0, cycle, settle=False)
        if job.together:
            self.arm_line(job, 1, cycle, settle=False)

    def arm_line(self, job, line, cycle, settle, exempt=False):
        state = LineState()
        if settle:
            state.state = "settle"
            state.settle_end = cycle + SETTLE_CYCLES - 1
            state.exempt = exempt
        else:
            state.state = "count"
            state.count_start = cycle
        self.lines[line] = state

    def discard_attempt(self, job, cycle):
        """Close every line and drop the captures of a guard-flagged attempt."""
        job.rearm_at = cycle + 1
        job.windows = []
        job.rep_retries += 1
        job.stats.retries += 1
        for line in range(NUM_LINES):
            self.lines[line] = LineState()

    def captured(self, line, cycle):
        state = self.lines[line]
        return state.state == "captured" and state.seen <= cycle

    def rep_complete(self, job, cycle):
        if not all(self.captured(line, cycle) for line in range(job.lines)):
            return False
        if job.together and self.lines[1].capture < self.lines[0].capture - job.lead:
            return False
        return all(cycle >= release + GUARD_CYCLES - 1 for _, release in job.windows)

    def missing_line(self, job, cycle, expiry):
        missing = None
        for line in range(job.lines):
            state = self.lines[line]
            if state.seen is not None and abs(state.seen - expiry) <= NEAR:
                self.warn(cycle, f"line {line} captured close to the timeout")
            if missing is None and not self.captured(line, cycle):
                missing = line
        return 0 if missing is None else missing

    # ------------------------------------------------------------------------
    # Sequencer, one cycle of the running job
    # ------------------------------------------------------------------------
    def job_step(self, cycle, abort):
        job = self.job
        if job.phase == "settle" and cycle >= job.leave + 1 + SETTLE_CYCLES:
            if job.trig_wait:
                job.phase = "ready"
                job.ready_cycle = cycle
            else:
                self.arm_rep(job, cycle)
        if job.phase in ("settle", "ready") and job.trig_wait and job.arm_at is None:
            if not abort and cycle >= job.leave + job.timeout:
                self.end_job(cycle, rec.ERR_MISSING_TRIGGER, 0)
                return
        if job.phase == "ready" and job.arm_at is not None and cycle >= job.arm_at:
            self.arm_rep(job, cycle)
        if job.phase != "rep":
            if abort:
                self.end_job(cycle, rec.ERR_ABORTED, 0)
            return

        # Discard in g+1 and retry in g+2 after a guard error seen in g. An
        # abort or expiry in either cycle ends the job instead, and one in g+1
        # leaves the attempt uncounted with its captures still named.
        expiry = job.rep_arm + job.timeout
        if job.discard_at == cycle:
            job.discard_at = None
            if abort:
                self.end_job(cycle, rec.ERR_ABORTED, 0)
            elif cycle >= expiry:
                self.end_job(cycle, rec.ERR_MISSING_EDGE, self.missing_line(job, cycle, expiry))
            else:
                self.discard_attempt(job, cycle)
            return
        if job.rearm_at == cycle:
            job.rearm_at = None
            if abort:
                self.end_job(cycle, rec.ERR_ABORTED, 0)
                return
            if cycle >= expiry:
                self.end_job(cycle, rec.ERR_MISSING_EDGE, 0)
                return
            self.arm_attempt(job, cycle)

        self.guards = []
        for line in range(job.lines):
            self.line_step(job, line, cycle)
        if job.together:
            self.lead_check(job, cycle)
        self.window_check(job, cycle)

        if self.guards:
            for text in self.guards:
                self.warn(cycle, text + ", attempt discarded")
            if abort:
                self.end_job(cycle, rec.ERR_ABORTED, 0)
            elif cycle >= expiry:
                self.end_job(cycle, rec.ERR_MISSING_EDGE, self.missing_line(job, cycle, expiry))
            else:
                job.discard_at = cycle + 1
            return

        if self.rep_complete(job, cycle):
            last = job.rep >= job.reps
            self.complete_rep(job, cycle)
            if abort and not last:
                self.warn(cycle, "abort in the cycle a repetition completes")
                self.end_job(cycle, rec.ERR_ABORTED, 0)
            return
        if abort:
            self.end_job(cycle, rec.ERR_ABORTED, 0)
            return
        if cycle >= expiry:
            self.end_job(cycle, rec.ERR_MISSING_EDGE, self.missing_line(job, cycle, expiry))

    def window_check(self, job, cycle):
        """Rises in cycles R to R+3 of every release of the attempt, captured or not."""
        for line, release in job.windows:
            if release <= cycle < release + GUARD_CYCLES and self.rise_seen(line, cycle):
                self.guards.append(f"line {line} guard error after its release in cycle {release}")
            elif release + GUARD_CYCLES <= cycle < release + GUARD_CYCLES + NEAR and self.rise_seen(line, cycle):
                self.warn(cycle, f"line {line} rise close to its guard window")

    def line_step(self, job, line, cycle):
        state = self.lines[line]
        source = job.source(line)
        if state.state == "settle":
            if self.rise_seen(line, cycle):
                if state.exempt:
                    state.exempt = False
                else:
                    self.guards.append(f"line {line} guard error while settling")
                if cycle >= state.settle_end:
                    self.warn(cycle, f"line {line} rise in the last cycle of settling")
            if cycle >= state.settle_end:
                self.arm_line(job, line, cycle + 1, settle=False)
            return
        if state.state == "count":
            if state.counted < job.ordinal(line) - 1:
                if cycle >= state.count_start and self.rise_seen(line, cycle):
                    if cycle - state.count_start < NEAR:
                        self.warn(cycle, f"line {line} rise close to its arm")
                    # Only a line armed in this cycle leaves out the rise of
                    # a capture seen in the cycle before. A line armed earlier
                    # counts it, although its own synchronizer may show the
                    # rise one cycle after that of the capturing line.
                    fresh = cycle == state.count_start
                    if not fresh or cycle - 1 not in self.capture_seen.get(source, ()):
                        state.counted += 1
                return
            state.state = "wait"
        if state.state == "wait":
            if self.seen(line, cycle):
                return
            if job.together and line == 1:
                release0 = self.lines[0].release
                if release0 is None or release0 > cycle:
                    return
            state.release = cycle + 1
            state.state = "open"
            job.windows.append((line, state.release))
            return
        if state.state == "open":
            if cycle <= state.release:
                return
            bits = self.macro.word(line, cycle, source, state.release * self.period)
            if not bits.any():
                return
            state.capture = cycle
            state.seen = cycle + CAPTURE_SEEN
            self.capture_seen.setdefault(source, set()).add(state.seen)
            state.count, state.nonmono, state.overrun = decode_word(bits)
            state.edge_time = self.macro.first_rise_after(source, state.release * self.period)
            state.state = "captured"
            return
        if state.state == "captured" and cycle == state.seen and not job.together:
            following = line + 1
            if following < job.lines:
                if job.source(following) == source:
                    self.arm_line(job, following, cycle, settle=True, exempt=True)
                else:
                    # Another source needs no settling. A rise in the arm
                    # cycle is a guard error and is not counted.
                    self.arm_line(job, following, cycle + 1, settle=False)
                    if self.rise_seen(following, cycle):
                        self.guards.append(f"line {following} guard error in its arm cycle")

    def lead_check(self, job, cycle):
        start = self.lines[0]
        stop = self.lines[1]
        if stop.state != "captured":
            return
        limit = stop.capture + job.lead
        if start.capture is not None and start.capture <= limit:
            if limit - start.capture < NEAR and start.capture > stop.capture:
                self.warn(cycle, "start captured close to the stop lead limit")
            return
        if cycle >= limit + CAPTURE_SEEN + 1:
            if start.capture is not None and start.capture - limit <= NEAR:
                self.warn(cycle, "start captured close to the stop lead limit")
            self.arm_line(job, 1, cycle, settle=False)

    # ------------------------------------------------------------------------
    # Measurements
    # ------------------------------------------------------------------------
    def fine(self, job, line, count):
        table = job.table
        index = min(count, 255)
        if table.kind == "linear":
            return rec.linear_center(index, self.regs[REG_TAP_NOMINAL]), True
        return table.centers[line][index] if table.exact else 0, table.exact

    def complete_rep(self, job, cycle):
        used = range(job.lines)
        caps = [self.lines[l] for l in used]
        flags = 0
        exact = True
        fines = []
        for line, cap in enumerate(caps):
            value, known = self.fine(job, line, cap.count)
            fines.append(value)
            exact &= known
            if cap.nonmono or cap.overrun:
                flags |= rec.FLAG_CODE
        # Measurements without a coarse error take the count from the capture
        # clocks, which the arbiter must reproduce. A coarse measurement takes
        # it from the stamp rules, because its level rise need not be the
        # captured edge.
        positions = []
        rises = []
        for line, cap in enumerate(caps):
            rise, position, coarse = self.stamp_position(line, cap, fines[line])
            for begin, end in self.ps_windows:
                if begin <= rise <= end:
                    coarse = True
                if begin - NEAR <= rise <= begin + 1 or end - 1 <= rise <= end + NEAR:
                    self.warn(cycle, f"line {line} rise seen in cycle {rise} close to the reset coarse window"
                                     f" {begin} to {end}")
            if coarse:
                flags |= rec.FLAG_COARSE
                position = rise
            positions.append(position)
            rises.append(rise)

        # The span S of an edge counts from the first stamped rise of the
        # measurement and saturates at 2^(COARSE_W+1) - 1. A saturated edge
        # is placed at that span with no slip, so its count is no longer the
        # clock count of the captured words.
        span_max = (2 << self.coarse_w) - 1
        first = min(rises)
        saturated = [rise - first >= span_max for rise in rises]
        for line in range(len(caps)):
            if saturated[line]:
                positions[line] = first + span_max
        captures = [cap.capture for cap in caps]
        if flags & rec.FLAG_COARSE or any(saturated):
            captures = positions
        else:
            for line in range(1, len(caps)):
                if positions[line] - positions[0] != captures[line] - captures[0]:
                    self.warn(cycle, f"stamp rules give a count {positions[line] - positions[0]} for line {line},"
                                     f" the capture clocks {captures[line] - captures[0]}")
        limit = 1 << self.coarse_w
        if any(saturated):
            flags |= rec.FLAG_RANGE
        period_fs = self.regs[REG_PERIOD_FS]

        # Interval to one line, modulo 2^42, and whether its count or its
        # femtosecond value is out of range
        def interval(line):
            count = captures[line] - captures[0]
            fine = rec.wrap_signed((count << 16) + fines[0] - fines[line], rec.INTERVAL_W)
            value = rec.interval_fs(fine, period_fs)
            if not rec.fits_signed(value, rec.VALUE_W):
                return 0, True
            return value, abs(count) >= limit

        payload = []
        if job.mode <= 4:
            value, bad = interval(1)
            if bad:
                flags |= rec.FLAG_RANGE
            payload = [value & rec.MASK64]
            truth = caps[1].edge_time - caps[0].edge_time
        else:
            high, bad_high = interval(1)
            whole, bad_whole = interval(2)
            value = 0
            if bad_high or bad_whole or whole <= 0 or high < 0:
                flags |= rec.FLAG_RANGE
            elif job.mode == 5:
                value = rec.duty_value(high, whole)
            else:
                value = rec.frequency_value(whole)
            if value >= 1 << (rec.VALUE_W - 1):
                flags |= rec.FLAG_RANGE
                value = 0
            payload = [value & rec.MASK64, high & rec.MASK64, whole & rec.MASK64]
            truth = None

        code = rec.flags_code(flags)
        job.stats.add(value, flags, job.hist_shift)
        record = None
        if job.report:
            beats = [rec.header(rec.REC_MEAS, job.mode, job.tag, job.rep, len(payload), code, 0, flags)]
            beats += payload
            context = self.edge_context(job, caps, fines)
            kind = "exact" if exact else "unknown"
            record = self.add_stats(rec.Record(beats, cycle, context, kind, truth=truth), cycle)
            job.records.add(record)
        if flags:
            self.post_event(cycle, IRQ_MEAS_ERR, error=error_info(code, 0, job.tag, job.rep),
                            record=record, job=job, flags=1 << code)
        job.exact &= exact
        if job.rep >= job.reps:
            self.end_job(cycle, rec.ERR_NONE, 0)
        else:
            self.arm_rep(job, cycle + 1)

    def edge_context(self, job, caps, fines):
        parts = [f"job tag {job.tag} mode {job.mode} rep {job.rep}"
                 + (f" after {job.rep_retries} discarded attempts" if job.rep_retries else "") + ":"]
        for line, cap in enumerate(caps):
            source = job.source(line)
            edge = "fall" if source[2] else "rise"
            parts.append(f"line{line} ch{source[1]} {edge} at {cap.edge_time} fs released in cycle {cap.release},"
                         f" word of cycle {cap.capture} count {cap.count} fine {fines[line]}"
                         + (" nonmono" if cap.nonmono else "") + (" overrun" if cap.overrun else "") + ";")
        return " ".join(parts)

    def end_job(self, cycle, code, edge):
        job = self.job
        job.phase = "done"
        job.end_cycle = cycle
        if code:
            self.post_event(cycle, IRQ_JOB_DONE | IRQ_JOB_ERR, 1,
                            error_info(code, edge, job.tag, job.stats.done), job=job, flags=1 << code)
        else:
            self.post_event(cycle, IRQ_JOB_DONE, 1, job=job)
        stats = job.stats
        context = (f"job tag {job.tag} mode {job.mode} ended in cycle {cycle} with code {code},"
                   f" {stats.retries} discarded attempts")
        kind = "exact" if job.exact else "unknown"
        beats = [rec.header(rec.REC_SUM, job.mode, job.tag, stats.done, 8, code, edge, stats.flags)]
        job.summary_index = self.add_stats(rec.Record(beats + stats.summary_payload(), cycle, context, kind), cycle)
        beats = [rec.header(rec.REC_HIST, job.mode, job.tag, stats.valid, 16, code, edge, 0)]
        histogram = rec.Record(beats + stats.hist_payload(), cycle, context, kind)
        start = self.port_free
        self.send(histogram, start)
        self.count_passing(histogram, cycle, start)
        self.job_free = cycle + JOB_GAP
        self.held_until = cycle + 8
        for line in range(NUM_LINES):
            self.sources[line].append((cycle + 1, None))
        self.sample_cache.clear()


def predict(case, out):
    model = Model(case, out)
    model.run()
    # Without a run, each hold is placed on the stream of the previous
    # prediction, until no drop moves. A drop moves the records after it,
    # so every hold can take one more round.
    drops = {}
    for _ in range(len(model.holds) + 1 if model.observed_holds is None else 0):
        estimate = model.estimated_drops()
        if estimate == drops:
            break
        drops = estimate
        model = Model(case, out, drops)
        model.run()
    return model
