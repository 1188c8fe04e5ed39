# ============================================================================
# ps_model.py : reference model of the pattern sequencer
# ============================================================================

import bisect
from collections import defaultdict, deque
from pathlib import Path

INSTANCES = 2
NEVER = 1 << 62
MAX_DIFFERENCES = 20

# ============================================================================
# Geometry and words
# ============================================================================
LINES = 4096
LINE_MASK = LINES - 1
PINS = 8
LOOP_DEPTH = 4
CALL_DEPTH = 4
TRACK_FULL = 63
CAPTURE_DEPTH = 256
VNUM_MASK = (1 << 40) - 1
SEQ_MASK = (1 << 15) - 1
FAIL_COUNT_MAX = (1 << 32) - 1
PIN_COUNT_MAX = (1 << 16) - 1
WORD_MASK = 0xFFFF_FFFF

END_BIT = 1 << 30
TRIG_BIT = 1 << 31
ERROR_BIT = 1 << 31
PAD_CODES = 0x00DB_6DB6
SET_LSB = 24

# Operations
OP_NEXT, OP_LOOP, OP_ENDLOOP, OP_JUMP, OP_CALL, OP_RETURN, OP_MATCH, OP_ENDMATCH, OP_END = range(9)

# Pattern error causes
CAUSE_RESERVED, CAUSE_LOOP_DEPTH, CAUSE_CALL_DEPTH, CAUSE_MATCH_NESTED = 0, 1, 2, 3
CAUSE_END_IN_MATCH, CAUSE_ENDLOOP, CAUSE_RETURN, CAUSE_ENDMATCH = 4, 5, 6, 7

# Error codes and result sequence causes
ERR_PATTERN, ERR_SEQUENCE, ERR_TG, ERR_TIMEOUT = 1, 2, 3, 4
SEQ_NO_ENTRY, SEQ_NUMBER, SEQ_LAST = 0, 1, 2

# End causes
END_NONE, END_NORMAL, END_ERROR, END_ABORT = 0, 1, 2, 3

# ============================================================================
# Register map
# ============================================================================
ID = 0x0000
CTRL = 0x0004
CONFIG = 0x0008
START_ADDR = 0x000C
PAD_SET = 0x0010
STATUS = 0x0014
IRQ_EN = 0x0018
IRQ_FLAGS = 0x001C
ERR_INFO = 0x0020
ERR_VECTOR_LO = 0x0024
ERR_VECTOR_HI = 0x0028
VECTOR_COUNT_LO = 0x002C
VECTOR_COUNT_HI = 0x0030
RESULT_COUNT_LO = 0x0034
RESULT_COUNT_HI = 0x0038
FAIL_COUNT = 0x003C
CAPTURE_COUNT = 0x0040
PIN_FAIL = 0x0060
CAPTURE = 0x4000
CAPTURE_END = 0x4800
PATTERN = 0x8000

PS_ID = 0x5053_0001
CONFIG_RESET = 0x2
CONFIG_MASK = 0x3
START_ADDR_MASK = 0xFFF
PAD_SET_MASK = 0x3F
IRQ_MASK = 0x7F

CTRL_START = 0x1
CTRL_ABORT = 0x2
CONFIG_STOP_ON_FAIL = 0x1
CONFIG_LOCAL = 0x2

IRQ_DONE, IRQ_PATTERN, IRQ_SEQUENCE, IRQ_TG_ERROR = 0x01, 0x02, 0x04, 0x08
IRQ_MATCH_TIMEOUT, IRQ_OVERFLOW, IRQ_STOP = 0x10, 0x20, 0x40
IRQ_OF_CODE = {ERR_PATTERN: IRQ_PATTERN, ERR_SEQUENCE: IRQ_SEQUENCE, ERR_TG: IRQ_TG_ERROR,
               ERR_TIMEOUT: IRQ_MATCH_TIMEOUT}

READ_ONLY = {ID, STATUS, ERR_INFO, ERR_VECTOR_LO, ERR_VECTOR_HI, VECTOR_COUNT_LO, VECTOR_COUNT_HI,
             RESULT_COUNT_LO, RESULT_COUNT_HI, FAIL_COUNT, CAPTURE_COUNT}
IDLE_ONLY = {CONFIG, START_ADDR, PAD_SET}
FIELD_MASK = {CONFIG: CONFIG_MASK, START_ADDR: START_ADDR_MASK, PAD_SET: PAD_SET_MASK,
              IRQ_EN: IRQ_MASK}
RESET_VALUE = {CONFIG: CONFIG_RESET, START_ADDR: 0, PAD_SET: 0, IRQ_EN: 0}

# Cycle rules
START_TO_VECTOR = 4
DECISION_TO_VECTOR = 4
RESET_TO_READY = 3
MEMORY_WAIT_MAX = 4
FLAG_DELAY = 1        # error pulse or done pulse to register visibility


class CaseError(Exception):
    """The case or the log cannot be used by the model."""


def pad_word(pad_set, last):
    return PAD_CODES | (pad_set << SET_LSB) | (END_BIT if last else 0)


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def region(addr):
    """Kind of an aligned byte address: reg, pin, capture, pattern or None."""
    if addr & 3:
        return None
    if addr in READ_ONLY or addr in (CTRL, CONFIG, START_ADDR, PAD_SET, IRQ_EN, IRQ_FLAGS):
        return "reg"
    if PIN_FAIL <= addr < PIN_FAIL + 4 * PINS:
        return "pin"
    if CAPTURE <= addr < CAPTURE_END:
        return "capture"
    if addr >= PATTERN:
        return "pattern"
    return None


# ============================================================================
# Program execution
# ============================================================================
class Item:
    """One vector the sequencer is expected to send."""
    __slots__ = ("word", "line", "pad", "body", "iter_end", "match_last", "last", "error")

    def __init__(self, word, line, pad=False, body=False, iter_end=False, match_last=False,
                 last=False, error=None):
        self.word = word
        self.line = line
        self.pad = pad
        self.body = body
        self.iter_end = iter_end
        self.match_last = match_last
        self.last = last
        self.error = error


class Frame:
    __slots__ = ("kind", "body", "remaining", "ret")

    def __init__(self, kind, body=0, remaining=0, ret=0):
        self.kind = kind
        self.body = body
        self.remaining = remaining
        self.ret = ret


class Executor:
    """Runs a program line by line and yields its vectors in order. A match
    loop stops it after the last vector of its ENDMATCH line until decide()."""

    def __init__(self, read_line, start, pad_set):
        self.read_line = read_line
        self.pad_set = pad_set
        self.stack = []
        self.loops = 0
        self.calls = 0
        self.matches = 0
        self.waiting = False
        self.decision = None
        self._gen = self._vectors(start & LINE_MASK)

    def next(self):
        if self.waiting:
            raise CaseError("model: next vector asked for during a match wait")
        try:
            return next(self._gen)
        except StopIteration:
            raise CaseError("model: vector asked for after the last one")

    def decide(self, passed):
        """Takes the decision of the waiting match loop; returns True for a
        match timeout."""
        frame = self.stack[-1]
        self.waiting = False
        self.decision = passed
        return not passed and frame.remaining == 1

    def _fault(self, op):
        top = self.stack[-1].kind if self.stack else None
        if op > OP_END:
            return CAUSE_RESERVED
        if op == OP_LOOP and self.loops >= LOOP_DEPTH:
            return CAUSE_LOOP_DEPTH
        if op == OP_CALL and self.calls >= CALL_DEPTH:
            return CAUSE_CALL_DEPTH
        if op == OP_MATCH and self.matches:
            return CAUSE_MATCH_NESTED
        if op == OP_END and self.matches:
            return CAUSE_END_IN_MATCH
        if op == OP_ENDLOOP and top != "loop":
            return CAUSE_ENDLOOP
        if op == OP_RETURN and top != "call":
            return CAUSE_RETURN
        if op == OP_ENDMATCH and top != "match":
            return CAUSE_ENDMATCH
        return None

    def _vectors(self, pc):
        while True:
            line = self.read_line(pc)
            op = (line >> 32) & 0xF
            repeats = (line >> 36) & 0xFFF
            arg = (line >> 48) & 0xFFFF
            cause = self._fault(op)
            if cause is not None:
                yield Item(pad_word(self.pad_set, True), pc, pad=True, last=True,
                           error=(cause, pc))
                return
            word = line & WORD_MASK & ~END_BIT
            body = self.matches > 0
            for index in range(repeats + 1):
                vector = word if index == 0 else word & ~TRIG_BIT
                final = index == repeats
                iter_end = op == OP_ENDMATCH and final
                match_last = iter_end and self.stack[-1].remaining == 1
                last = op == OP_END and final
                if last:
                    vector |= END_BIT
                if iter_end:
                    self.waiting = True
                yield Item(vector, pc, body=body, iter_end=iter_end, match_last=match_last,
                           last=last)
            following = (pc + 1) & LINE_MASK
            if op == OP_NEXT:
                pc = following
            elif op == OP_LOOP:
                self.stack.append(Frame("loop", body=following, remaining=arg + 1))
                self.loops += 1
                pc = following
            elif op == OP_ENDLOOP:
                frame = self.stack[-1]
                frame.remaining -= 1
                if frame.remaining:
                    pc = frame.body
                else:
                    self.stack.pop()
                    self.loops -= 1
                    pc = following
            elif op == OP_JUMP:
                pc = arg & LINE_MASK
            elif op == OP_CALL:
                self.stack.append(Frame("call", ret=following))
                self.calls += 1
                pc = arg & LINE_MASK
            elif op == OP_RETURN:
                pc = self.stack.pop().ret
                self.calls -= 1
            elif op == OP_MATCH:
                self.stack.append(Frame("match", body=following, remaining=arg + 1))
                self.matches += 1
                pc = following
            elif op == OP_ENDMATCH:
                frame = self.stack[-1]
                if self.decision is None:
                    raise CaseError("model: match loop continued without a decision")
                if self.decision or frame.remaining == 1:
                    self.stack.pop()
                    self.matches -= 1
                    pc = following
                else:
                    frame.remaining -= 1
                    pc = frame.body
                self.decision = None
            else:
                return


# ============================================================================
# Register timelines
# ============================================================================
class Field:
    """A register field as a list of assignments, each visible from vmin at
    the earliest and from vmax at the latest."""

    def __init__(self, value):
        self.events = [(-NEVER, -NEVER, value)]
        self.early = [(-NEVER, 0, value)]
        self.late = [(-NEVER, 0, value)]

    def assign(self, vmin, value, vmax=None):
        vmax = vmin if vmax is None else vmax
        order = len(self.events)
        self.events.append((vmin, vmax, value))
        bisect.insort(self.early, (vmin, order, value))
        bisect.insort(self.late, (vmax, order, value))

    def at(self, cycle, late=False):
        series = self.late if late else self.early
        return series[bisect.bisect_right(series, (cycle, NEVER)) - 1][2]


class Count:
    """Events of a count since the last clear, each visible between its
    cycle + lag_min and its cycle + lag_max."""

    def __init__(self, lag_min, lag_max, limit):
        self.lag_min = lag_min
        self.lag_max = lag_max
        self.limit = limit
        self.clears = [-NEVER]
        self.epochs = [([], [0])]

    def clear(self, cycle):
        self.clears.append(cycle)
        self.epochs.append(([], [0]))

    def add(self, cycle, weight=1):
        cycles, sums = self.epochs[-1]
        cycles.append(cycle)
        sums.append(sums[-1] + weight)

    def total(self):
        return self.epochs[-1][1][-1]

    def range_at(self, cycle):
        epoch = bisect.bisect_right(self.clears, cycle) - 1
        cycles, sums = self.epochs[epoch]
        low = sums[bisect.bisect_right(cycles, cycle - self.lag_max)]
        high = sums[bisect.bisect_right(cycles, cycle - self.lag_min)]
        return min(low, self.limit), min(high, self.limit)


# ============================================================================
# One run
# ============================================================================
class Run:
    def __init__(self, start, executor, pad_set, stop_on_fail, local):
        self.a = start
        self.executor = executor
        self.pad_set = pad_set
        self.stop_on_fail = stop_on_fail
        self.local = local
        self.tracker = deque()
        self.vnum = 0
        self.results = 0
        self.iter_mask = 0
        self.mode = "prog"
        self.verdicts = []          # [r, pass, d or None]
        self.waiting = None
        self.decision = None
        self.request_from = None
        self.stop_t = None
        self.stop_effective = None
        self.stop_waiting = False
        self.last_line = 0
        self.end_waiting = False
        self.end_taken = None
        self.end_kind = None
        self.r = None               # normal end, END result cycle
        self.e = None               # end at once
        self.reset_at = None
        self.pulses = []            # (cycle, code, cause, line, vector)
        self.full_cycles = []
        self.latencies = []
        self.take_cycles = []

    def running_last(self):
        """Last cycle with STATUS.RUNNING set."""
        if self.r is not None:
            return self.r + 1
        if self.e is not None:
            return self.e + 1
        if self.reset_at is not None:
            return self.reset_at - 1
        return NEVER

    def active(self, cycle):
        """Results, decisions and stops are taken in this cycle."""
        if cycle <= self.a:
            return False
        if self.r is not None and cycle > self.r:
            return False
        if self.e is not None and cycle > self.e:
            return False
        return self.reset_at is None or cycle < self.reset_at


# ============================================================================
# Case and log
# ============================================================================
def number(text):
    return int(text.replace("_", ""), 0)


class Command:
    __slots__ = ("cycle", "kind", "addr", "data", "strb", "mask", "value", "line_no")


class CaseInfo:
    def __init__(self, path):
        self.path = Path(path)
        self.name = self.path.stem
        self.cycles = None
        self.sync = "and"
        self.stub = False
        self.apb = [[] for _ in range(INSTANCES)]
        self.checks = []
        for line_no, text in enumerate(self.path.read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith("#check"):
                self.checks.append(stripped.split()[1:])
                continue
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            try:
                self._line(words, line_no)
            except (ValueError, IndexError) as error:
                raise CaseError(f"case line {line_no}: {error}")
        if self.cycles is None:
            raise CaseError("case has no cycles line")

    def _line(self, words, line_no):
        kind = words[0]
        if kind == "cycles":
            self.cycles = number(words[1])
        elif kind == "sync":
            self.sync = words[1]
        elif kind == "source":
            self.stub = words[1] == "stub"
        elif kind in ("apb", "poll"):
            command = Command()
            command.line_no = line_no
            instance = number(words[1])
            command.cycle = number(words[2])
            command.mask = command.value = 0
            command.data = command.strb = 0
            if kind == "poll":
                command.kind = "P"
                command.addr = number(words[3])
                command.mask = number(words[4])
                command.value = number(words[5])
            else:
                command.kind = words[3]
                command.addr = number(words[4])
                if command.kind == "W":
                    command.data = number(words[5])
                    command.strb = number(words[6])
            self.apb[instance].append(command)


class Trace:
    """The log of one instance, as levels per cycle and transfers by cycle."""

    LEVELS = ("rst", "valid", "ready", "verdict_ready", "verdict_pass", "decision_valid",
              "decision_pass", "stopreq", "stop", "irq")

    def __init__(self):
        self.changes = {name: [] for name in self.LEVELS}
        self.takes = {}
        self.results = {}
        self.apb = []
        self.levels = {}

    def build(self, end):
        for name, changes in self.changes.items():
            size = end + 2
            array = bytearray(size)
            value = 1 if name == "rst" else 0
            first = 0
            for cycle, level in sorted(changes, key=lambda item: item[0]):
                cycle = min(max(cycle, 0), size)
                array[first:cycle] = bytes([value]) * (cycle - first)
                first, value = cycle, level
            array[first:size] = bytes([value]) * (size - first)
            self.levels[name] = array


def read_log(path):
    traces = [Trace() for _ in range(INSTANCES)]
    end = None
    for line_no, text in enumerate(Path(path).read_text().splitlines(), 1):
        words = text.split()
        if not words or words[0] == "fail":
            continue
        if words[0] == "end":
            end = int(words[1])
            continue
        try:
            kind, trace, cycle = words[0], traces[int(words[1])], int(words[2])
            if kind == "rst":
                trace.changes["rst"].append((cycle, int(words[3])))
            elif kind == "port":
                trace.changes["valid"].append((cycle, int(words[3])))
                trace.changes["ready"].append((cycle, int(words[4])))
            elif kind == "verdict":
                trace.changes["verdict_ready"].append((cycle, int(words[3])))
                trace.changes["verdict_pass"].append((cycle, int(words[4])))
            elif kind == "decision":
                trace.changes["decision_valid"].append((cycle, int(words[3])))
                trace.changes["decision_pass"].append((cycle, int(words[4])))
            elif kind in ("stopreq", "stop", "irq"):
                trace.changes[kind].append((cycle, int(words[3])))
            elif kind == "vec":
                trace.takes[cycle] = number(words[3])
            elif kind == "res":
                trace.results[cycle] = (number(words[3]), int(words[4]))
            elif kind == "apb":
                trace.apb.append((cycle, words[3], number(words[4]), number(words[5]),
                                  number(words[6]), number(words[7]), int(words[8])))
        except (ValueError, IndexError) as error:
            raise CaseError(f"log line {line_no}: {error}")
    if end is None:
        raise CaseError("log has no end line")
    for trace in traces:
        trace.build(end)
    return traces, end


# ============================================================================
# One instance
# ============================================================================
class Access:
    __slots__ = ("cycle", "start", "write", "addr", "wdata", "strb", "rdata", "err",
                 "expect", "mask", "expect_err")


class InstanceModel:
    def __init__(self, index, case, trace, end):
        self.index = index
        self.case = case
        self.trace = trace
        self.end = end
        self.levels = trace.levels
        self.differences = []
        self.diverged = False
        self.run = None
        self.runs = []
        self.in_reset = True
        self.ready_from = 0
        self.prev_take = -NEVER
        self.reads = []
        self.memory = {}            # line -> [value, known bits]
        self.capture = [None] * CAPTURE_DEPTH
        self.capture_checked = 0
        self.capture_matched = 0
        self.fields = {
            "running": Field(0), "match_wait": Field(0), "end_sent": Field(0),
            "stopped": Field(0), "end_cause": Field(END_NONE), "overflow": Field(0),
            CONFIG: Field(CONFIG_RESET), START_ADDR: Field(0), PAD_SET: Field(0),
            IRQ_EN: Field(0),
        }
        self.flag_events = []       # (vmin, vmax, kind, mask)
        self.epochs = [(-NEVER, None)]  # START or reset, from the cycle it shows
        self.vector_count = Count(1, 2, VNUM_MASK)
        self.result_count = Count(1, 2, VNUM_MASK)
        self.fail_count = Count(2, 2, FAIL_COUNT_MAX)
        self.pin_count = [Count(2, 2, PIN_COUNT_MAX) for _ in range(PINS)]
        self.capture_count = Count(2, 2, CAPTURE_DEPTH)
        self.overflow_from = None
        self.counts = [self.vector_count, self.result_count, self.fail_count,
                       self.capture_count] + self.pin_count
        self.hi_latch = {VECTOR_COUNT_HI: Field(0), RESULT_COUNT_HI: Field(0)}

    # ------------------------------------------------------------------------
    # Reporting
    # ------------------------------------------------------------------------
    def differ(self, cycle, text):
        self.differences.append((cycle, f"instance {self.index}: {text}"))

    def diverge(self, cycle, text):
        self.differ(cycle, text)
        self.diverged = True

    # ------------------------------------------------------------------------
    # Port log helpers
    # ------------------------------------------------------------------------
    def free(self, cycle):
        return not self.levels["valid"][cycle] or cycle in self.trace.takes

    def first_free(self, cycle):
        for index in range(cycle, self.end + 1):
            if self.free(index):
                return index
        return None

    def valid_start(self, cycle):
        start = cycle
        valid = self.levels["valid"]
        while start - 1 > self.prev_take and start - 1 >= 0 and valid[start - 1]:
            start -= 1
        return start

    def tracker_crowded(self, run, first, last):
        return any(first - 2 <= cycle <= last for cycle in run.full_cycles)

    # ------------------------------------------------------------------------
    # Main loop
    # ------------------------------------------------------------------------
    def simulate(self):
        accesses = self.match_accesses()
        by_cycle = defaultdict(list)
        for access in accesses:
            by_cycle[access.cycle].append(access)
        rst = self.levels["rst"]
        for cycle in range(self.end + 1):
            if self.diverged:
                break
            if not rst[cycle]:
                if not self.in_reset:
                    self.enter_reset(cycle)
                elif cycle == 0:
                    self.enter_reset(0)
                for access in by_cycle.get(cycle, []):
                    self.differ(cycle, f"APB access to 0x{access.addr:04x} completed in reset")
                continue
            if self.in_reset:
                self.in_reset = False
                self.ready_from = cycle + RESET_TO_READY
            run = self.run
            take = self.trace.takes.get(cycle)
            if take is not None:
                self.on_take(cycle, take)
            result = self.trace.results.get(cycle)
            if result is not None:
                self.on_result(cycle, *result)
            for access in by_cycle.get(cycle, []):
                self.on_access(access)
            if run is not None and not self.diverged:
                self.on_stop(run, cycle)
                self.on_decision(run, cycle)
                if len(run.tracker) >= TRACK_FULL:
                    run.full_cycles.append(cycle)
        if not self.diverged:
            self.check_levels()
            self.check_reads()

    # ------------------------------------------------------------------------
    # APB transfers: the access phase of each logged transfer
    # ------------------------------------------------------------------------
    def match_accesses(self):
        commands = self.case.apb[self.index]
        logged = self.trace.apb
        accesses = []
        position = 0
        previous = -NEVER
        for command in commands:
            setup = max(command.cycle, previous + 1)
            while True:
                if position >= len(logged):
                    return accesses
                cycle, kind, addr, wdata, strb, rdata, err = logged[position]
                position += 1
                want = "W" if command.kind == "W" else "R"
                if kind != want or addr != command.addr:
                    raise CaseError(f"log: APB transfer {position} of instance {self.index} "
                                    f"does not follow case line {command.line_no}")
                access = Access()
                access.cycle = cycle
                access.start = setup + 1
                access.write = kind == "W"
                access.addr = addr
                access.wdata = wdata
                access.strb = strb
                access.rdata = rdata
                access.err = err
                access.expect = None
                access.mask = 0
                access.expect_err = None
                accesses.append(access)
                previous = cycle
                setup = previous + 1
                if command.kind != "P" or rdata & command.mask == command.value:
                    break
        if position < len(logged):
            raise CaseError(f"log: more APB transfers of instance {self.index} than the case has")
        return accesses

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------
    def enter_reset(self, cycle):
        self.in_reset = True
        self.epochs.append((cycle, None))
        run = self.run
        if run is not None:
            run.reset_at = cycle
            run.end_kind = "reset"
            self.run = None
        for name, field in self.fields.items():
            field.assign(cycle, RESET_VALUE.get(name, 0) if not isinstance(name, str) else 0)
        self.fields["end_cause"].assign(cycle, END_NONE)
        for latch in self.hi_latch.values():
            latch.assign(cycle, 0)
        self.flag_events.append((cycle, cycle, "reset", IRQ_MASK))
        for count in self.counts:
            count.clear(cycle)
        self.overflow_from = None

    # ------------------------------------------------------------------------
    # Register access
    # ------------------------------------------------------------------------
    def running_at(self, cycle):
        return self.fields["running"].at(cycle)

    def on_access(self, access):
        cycle, addr = access.cycle, access.addr
        kind = region(addr)
        start = access.start

        # Timing: registers without wait states, memories with at most 4
        earliest = max(start, self.ready_from)
        if kind in ("reg", "pin"):
            if cycle != earliest:
                self.differ(cycle, f"APB access to 0x{addr:04x} completed in cycle {cycle}, "
                                   f"expected {earliest} (no wait states)")
        elif cycle < earliest or cycle > earliest + MEMORY_WAIT_MAX:
            self.differ(cycle, f"APB access to 0x{addr:04x} completed in cycle {cycle}, "
                               f"expected {earliest} to {earliest + MEMORY_WAIT_MAX}")
        running = self.running_at(start)

        # Expected error
        if kind is None:
            error = True
        elif access.write:
            if access.strb == 0:
                error = False
            elif kind in ("pin", "capture") or addr in READ_ONLY:
                error = True
            elif addr in IDLE_ONLY or kind == "pattern":
                error = bool(running)
            elif addr == CTRL:
                command = access.wdata & strobe_mask(access.strb) & (CTRL_START | CTRL_ABORT)
                error = command == CTRL_START | CTRL_ABORT or (
                    command & CTRL_START and bool(running))
            else:
                error = False
        else:
            error = kind in ("pattern", "capture") and bool(running)
        access.expect_err = int(error)
        if access.err != access.expect_err:
            self.differ(cycle, f"APB {'write' if access.write else 'read'} of 0x{addr:04x}: "
                               f"PSLVERR {access.err}, expected {access.expect_err}")
        if error or access.err:
            return
        if access.write:
            self.on_write(access, kind)
        elif kind == "pattern":
            self.read_pattern(access)
        elif kind == "capture":
            self.read_capture(access)
        else:
            self.reads.append(access)

    def on_write(self, access, kind):
        cycle, addr = access.cycle, access.addr
        mask = strobe_mask(access.strb)
        if mask == 0:
            return
        visible = cycle + 1
        if kind == "pattern":
            line = (addr - PATTERN) >> 3
            shift = 32 * ((addr >> 2) & 1)
            value, known = self.memory.get(line, (0, 0))
            value = (value & ~(mask << shift)) | ((access.wdata & mask) << shift)
            self.memory[line] = (value, known | (mask << shift))
        elif addr in FIELD_MASK:
            field = self.fields[addr]
            old = field.at(cycle)
            field.assign(visible, ((old & ~mask) | (access.wdata & mask)) & FIELD_MASK[addr])
        elif addr == IRQ_FLAGS:
            clear = access.wdata & mask & IRQ_MASK
            if clear:
                self.flag_events.append((visible, visible, "clear", clear))
        elif addr == CTRL:
            command = access.wdata & mask
            if command & CTRL_START:
                self.start_run(cycle)
            elif command & CTRL_ABORT:
                run = self.run
                if run is not None and run.active(cycle) and run.e is None and run.r is None:
                    self.end_at_once(run, cycle, "abort")

    def read_pattern(self, access):
        line = (access.addr - PATTERN) >> 3
        shift = 32 * ((access.addr >> 2) & 1)
        value, known = self.memory.get(line, (0, 0))
        access.expect = (value >> shift) & WORD_MASK
        access.mask = (known >> shift) & WORD_MASK
        self.compare_read(access)

    def read_capture(self, access):
        entry = (access.addr - CAPTURE) >> 3
        shift = 32 * ((access.addr >> 2) & 1)
        value = self.capture[entry]
        if value is None:
            return
        access.expect = (value >> shift) & WORD_MASK
        access.mask = WORD_MASK
        self.capture_checked += 1
        if self.compare_read(access):
            self.capture_matched += 1

    def compare_read(self, access):
        if (access.rdata ^ access.expect) & access.mask:
            self.differ(access.cycle, f"APB read of 0x{access.addr:04x}: 0x{access.rdata:08x}, "
                                      f"expected 0x{access.expect:08x} on bits "
                                      f"0x{access.mask:08x}")
            return False
        return True

    # ------------------------------------------------------------------------
    # Run control
    # ------------------------------------------------------------------------
    def read_line(self, line):
        value, known = self.memory.get(line, (0, 0))
        if known & 0xFFFF_FFFF_BFFF_FFFF != 0xFFFF_FFFF_BFFF_FFFF:
            raise CaseError(f"the program reaches line {line}, which the case never wrote")
        return value

    def start_run(self, cycle):
        config = self.fields[CONFIG].at(cycle)
        pad_set = self.fields[PAD_SET].at(cycle)
        start = self.fields[START_ADDR].at(cycle)
        executor = Executor(self.read_line, start, pad_set)
        run = Run(cycle, executor, pad_set, bool(config & CONFIG_STOP_ON_FAIL),
                  bool(config & CONFIG_LOCAL))
        self.run = run
        self.runs.append(run)
        visible = cycle + 1
        self.epochs.append((visible, run))
        self.fields["running"].assign(visible, 1)
        for name in ("match_wait", "end_sent", "stopped", "overflow"):
            self.fields[name].assign(visible, 0)
        self.fields["end_cause"].assign(visible, END_NONE)
        for count in self.counts:
            count.clear(visible)
        for latch in self.hi_latch.values():
            latch.assign(visible, 0)
        self.overflow_from = None

    def end_at_once(self, run, cycle, kind):
        run.e = cycle
        run.end_kind = kind
        run.end_waiting = run.waiting is not None
        gone = cycle + 2
        self.fields["running"].assign(gone, 0)
        self.fields["end_cause"].assign(gone, END_ABORT if kind == "abort" else END_ERROR)
        if run.waiting is not None:
            self.fields["match_wait"].assign(cycle + 1, 0, gone)
        self.fields["match_wait"].assign(gone, 0)

    def end_normally(self, run, cycle):
        run.r = cycle
        run.end_kind = "normal"
        gone = cycle + 2
        self.fields["running"].assign(gone, 0)
        self.fields["end_cause"].assign(gone, END_NORMAL)
        self.fields["match_wait"].assign(gone, 0)
        self.flag_events.append((gone, gone, "set", IRQ_DONE))
        if run.tracker:
            self.differ(cycle, "END result with vectors still in flight")

    def report(self, run, pulse, code, cause, line, vector):
        run.pulses.append((pulse, code, cause, line, vector))
        visible = pulse + FLAG_DELAY
        self.flag_events.append((visible, visible, "set", IRQ_OF_CODE[code]))

    # ------------------------------------------------------------------------
    # Vector port
    # ------------------------------------------------------------------------
    def on_take(self, cycle, word):
        run = self.run
        start = self.valid_start(cycle)
        self.prev_take = cycle
        if run is None or (run.e is not None and cycle > run.e + 1):
            self.diverge(cycle, f"vector 0x{word:08x} taken while idle")
            return
        if run.end_taken is not None:
            self.diverge(cycle, f"vector 0x{word:08x} taken after the vector with END")
            return
        run.take_cycles.append(cycle)
        self.vector_count.add(cycle)
        item = self.expected_vector(run, cycle, start)
        if item is None:
            return
        if word != item.word:
            what = "pad" if item.pad else f"line {item.line}"
            self.diverge(cycle, f"vector {run.vnum} is 0x{word:08x}, expected 0x{item.word:08x} "
                                f"({what})")
            return
        if item.iter_end:
            run.mode = "wait"
        if item.last:
            run.end_taken = cycle
            self.fields["end_sent"].assign(cycle + 1, 1, cycle + 2)
            if run.stop_t is not None and run.stop_effective is None:
                run.stop_effective = False
        if item.error is not None:
            cause, line = item.error
            self.report(run, start, ERR_PATTERN, cause, line, run.vnum)
        elif not item.pad:
            run.last_line = item.line
        run.tracker.append((cycle, run.vnum, item))
        run.vnum += 1

    def expected_vector(self, run, cycle, start):
        stop = run.stop_t
        if stop is not None and start >= stop + 2 and run.mode != "done":
            load = self.first_free(stop + 1)
            if load is not None and start != load + 1 and \
                    not self.tracker_crowded(run, stop, start):
                self.differ(cycle, f"END pad after the stop in cycle {stop} valid from cycle "
                                   f"{start}, expected {load + 1}")
            run.stop_effective = True
            run.mode = "done"
            self.fields["stopped"].assign(start, 1)
            self.flag_events.append((start, start, "set", IRQ_STOP))
            return Item(pad_word(run.pad_set, True), run.last_line, pad=True, last=True)
        if run.mode == "wait":
            return Item(pad_word(run.pad_set, False), run.last_line, pad=True)
        if run.mode == "decided":
            decided = run.decision
            load = self.first_free(decided + DECISION_TO_VECTOR - 1)
            if load is None or start <= load:
                return Item(pad_word(run.pad_set, False), run.last_line, pad=True)
            if start != load + 1 and not self.tracker_crowded(run, decided, start):
                self.differ(cycle, f"first vector after the decision in cycle {decided} valid "
                                   f"from cycle {start}, expected {load + 1}")
            if load == decided + DECISION_TO_VECTOR - 1:
                run.latencies.append(start - decided)
            run.mode = "prog"
        if run.mode == "done":
            self.diverge(cycle, "vector taken after the END pad")
            return None
        return run.executor.next()

    # ------------------------------------------------------------------------
    # Result port
    # ------------------------------------------------------------------------
    def on_result(self, cycle, word, last):
        run = self.run
        if run is None or not run.active(cycle):
            return
        run.results += 1
        self.result_count.add(cycle)
        entry = run.tracker[0] if run.tracker and run.tracker[0][0] < cycle else None
        if word & ERROR_BIT:
            code, cause = ERR_TG, 0
        elif entry is None:
            code, cause = ERR_SEQUENCE, SEQ_NO_ENTRY
        elif (word >> 16) & SEQ_MASK != entry[1] & SEQ_MASK:
            code, cause = ERR_SEQUENCE, SEQ_NUMBER
        elif bool(last) != entry[2].last:
            code, cause = ERR_SEQUENCE, SEQ_LAST
        else:
            code = None
        if code is not None:
            line = entry[2].line if entry is not None else 0
            self.report(run, cycle + 1, code, cause, line, run.results - 1)
            self.end_at_once(run, cycle, "error")
            return

        run.tracker.popleft()
        _, vector, item = entry
        fail = word & 0xFF
        if item.pad:
            pass
        elif item.body:
            run.iter_mask |= fail
            if item.iter_end:
                self.form_verdict(run, cycle, item, vector)
        elif fail:
            self.count_fail(run, cycle, vector, item.line, fail, kind=0)
        if item.last:
            self.end_normally(run, cycle)

    def form_verdict(self, run, cycle, item, vector):
        mask = run.iter_mask
        run.iter_mask = 0
        if run.stop_t is not None and run.stop_t < cycle:
            return
        run.waiting = {"r": cycle, "pass": mask == 0, "mask": mask, "line": item.line,
                       "vector": vector}
        run.verdicts.append([cycle, mask == 0, None])
        self.fields["match_wait"].assign(cycle + 1, 1)

    def count_fail(self, run, cycle, vector, line, mask, kind):
        self.fail_count.add(cycle)
        for pin in range(PINS):
            if kind == 0 and mask >> pin & 1:
                self.pin_count[pin].add(cycle)
        entries = self.capture_count.total()
        self.capture_count.add(cycle)
        if entries < CAPTURE_DEPTH:
            self.capture[entries] = (vector & VNUM_MASK) | (line << 40) | (mask << 52) | \
                (kind << 60)
        else:
            visible = cycle + 2
            if self.overflow_from is None:
                self.overflow_from = visible
                self.fields["overflow"].assign(visible, 1)
            self.flag_events.append((visible, visible, "set", IRQ_OVERFLOW))
        if run.stop_on_fail and run.request_from is None:
            run.request_from = cycle + 1

    # ------------------------------------------------------------------------
    # Stop and match decision
    # ------------------------------------------------------------------------
    def on_stop(self, run, cycle):
        if run.stop_t is not None or not run.active(cycle) and not (
                run.r is not None and cycle == run.r + 1):
            return
        if run.local:
            taken = run.request_from is not None and run.request_from <= cycle
        else:
            taken = bool(self.levels["stop"][cycle])
        if taken:
            run.stop_t = cycle
            run.stop_waiting = run.waiting is not None
            if run.end_taken is not None or run.mode == "done":
                run.stop_effective = False
            if run.waiting is not None:
                self.fields["match_wait"].assign(cycle + 1, 0, NEVER)

    def on_decision(self, run, cycle):
        waiting = run.waiting
        if waiting is None or cycle <= waiting["r"] or not run.active(cycle):
            return
        if run.stop_t is not None and run.stop_t <= cycle:
            return
        if run.local:
            passed = waiting["pass"]
        elif self.levels["decision_valid"][cycle]:
            passed = bool(self.levels["decision_pass"][cycle])
        else:
            return
        run.waiting = None
        run.verdicts[-1][2] = cycle
        run.decision = cycle
        run.mode = "decided"
        self.fields["match_wait"].assign(cycle + 1, 0)
        if run.executor.decide(passed):
            self.count_fail(run, cycle, waiting["vector"], waiting["line"], waiting["mask"],
                            kind=1)
            self.report(run, cycle + 1, ERR_TIMEOUT, 0, waiting["line"], waiting["vector"])

    # ------------------------------------------------------------------------
    # Output levels
    # ------------------------------------------------------------------------
    def expected_levels(self):
        size = self.end + 1
        valid = [0] * size
        ready = [1] * size
        passing = [1] * size
        request = [0] * size

        def fill(array, first, last, value):
            for index in range(max(first, 0), min(last, size - 1) + 1):
                array[index] = value

        for run in self.runs:
            last = run.running_last()
            if run.reset_at is not None:
                last = min(last, run.reset_at - 1)
            # Vector port
            sending_to = self.end
            if run.end_taken is not None:
                sending_to = run.end_taken
            if run.e is not None:
                sending_to = min(sending_to, run.e)
            if run.reset_at is not None:
                sending_to = min(sending_to, run.reset_at - 1)
            # A stop in a + 1 sends its END pad from t + 2, ahead of a + 4
            first = run.a + START_TO_VECTOR
            if run.stop_t is not None and run.stop_effective:
                first = min(first, run.stop_t + 2)
            fill(valid, first, sending_to, 1)
            if run.e is not None:
                fill(valid, run.e + 1, run.e + 1, None)
            for cycle in run.full_cycles:
                fill(valid, cycle + 1, min(cycle + 2, sending_to), None)
            if run.local:
                continue

            # Verdict ports in sync mode
            neutral = last + 1
            if run.stop_t is not None:
                neutral = min(neutral, run.stop_t + 1)
            fill(ready, run.a + 1, neutral - 1, 0)
            fill(passing, run.a + 1, neutral - 1, None)
            for r, passed, decided in run.verdicts:
                until = neutral - 1 if decided is None else min(decided, neutral - 1)
                fill(ready, r + 1, until, 1)
                fill(passing, r + 1, until, int(passed))
            if run.request_from is not None:
                high_to = last if run.stop_t is None else min(last, run.stop_t)
                fill(request, run.a + 1, high_to, 0)
                fill(request, run.request_from, high_to, 1)
            if run.e is not None:
                for array in (ready, passing, request):
                    fill(array, run.e + 1, run.e + 1, None)
        return valid, ready, passing, request

    def flag_series(self, late):
        size = self.end + 2
        series = [0] * size
        events = sorted(((vmax if late else vmin), {"reset": 0, "clear": 1, "set": 2}[kind],
                         kind, mask) for vmin, vmax, kind, mask in self.flag_events)
        value = 0
        position = 0
        for cycle in range(size):
            while position < len(events) and events[position][0] <= cycle:
                _, _, kind, mask = events[position]
                if kind == "reset":
                    value = 0
                elif kind == "clear":
                    value &= ~mask
                else:
                    value |= mask
                position += 1
            series[cycle] = value
        return series

    def check_levels(self):
        valid, ready, passing, request = self.expected_levels()
        early = self.flag_series(False)
        late = self.flag_series(True)
        self.flags_early, self.flags_late = early, late
        enable = self.fields[IRQ_EN]
        enables = [0] * (self.end + 2)
        events = sorted((v, order, value) for order, (v, _, value) in enumerate(enable.events))
        value = 0
        position = 0
        for cycle in range(self.end + 2):
            while position < len(events) and events[position][0] <= cycle:
                value = events[position][2]
                position += 1
            enables[cycle] = value

        levels = self.levels
        rst = levels["rst"]
        names = (("vec_valid_o", "valid", valid), ("verdict_ready_o", "verdict_ready", ready),
                 ("verdict_pass_o", "verdict_pass", passing), ("stop_req_o", "stopreq", request))
        reported = set()
        for cycle in range(self.end + 1):
            in_reset = not rst[cycle]
            for label, name, expected in names:
                if label in reported:
                    continue
                want = expected[cycle]
                if in_reset:
                    want = 1 if name in ("verdict_ready", "verdict_pass") else 0
                if want is not None and levels[name][cycle] != want:
                    self.differ(cycle, f"{label} is {levels[name][cycle]}, expected {want}")
                    reported.add(label)
            if "irq_o" in reported:
                continue
            if in_reset or cycle == 0:
                want = 0 if in_reset else None
            else:
                first = early[cycle - 1] & enables[cycle - 1]
                second = late[cycle - 1] & enables[cycle - 1]
                want = int(bool(first)) if bool(first) == bool(second) else None
            if want is not None and levels["irq"][cycle] != want:
                self.differ(cycle, f"irq_o is {levels['irq'][cycle]}, expected {want}")
                reported.add("irq_o")

    # ------------------------------------------------------------------------
    # Register reads
    # ------------------------------------------------------------------------
    def error_record(self, cycle):
        """ERR_INFO and ERR_VECTOR."""
        run = None
        for start, owner in self.epochs:
            if start <= cycle:
                run = owner
        if run is None:
            return 0, 0
        pulses = [pulse for pulse in run.pulses if pulse[0] + FLAG_DELAY <= cycle]
        if not pulses:
            return 0, 0
        first = min(pulse[0] for pulse in pulses)
        pulse = min((pulse for pulse in pulses if pulse[0] == first), key=lambda item: item[1])
        _, code, cause, line, vector = pulse
        return code | cause << 4 | (line & LINE_MASK) << 16, vector

    def status(self, cycle):
        value = 0
        unknown = 0
        fields = self.fields
        for name, shift, width in (("running", 0, 1), ("match_wait", 1, 1), ("end_sent", 2, 1),
                                   ("stopped", 3, 1), ("end_cause", 4, 2), ("overflow", 8, 1)):
            early = fields[name].at(cycle)
            late = fields[name].at(cycle, late=True)
            value |= early << shift
            if early != late:
                unknown |= ((1 << width) - 1) << shift
        return value, WORD_MASK & ~unknown

    def register(self, access):
        """Expected read data and the mask of bits whose value is certain."""
        cycle, addr = access.cycle, access.addr
        full = WORD_MASK
        if addr == ID:
            return PS_ID, full
        if addr == CTRL:
            return 0, full
        if addr in FIELD_MASK:
            return self.fields[addr].at(cycle), full
        if addr == STATUS:
            return self.status(cycle)
        if addr == IRQ_FLAGS:
            early, late = self.flags_early[cycle], self.flags_late[cycle]
            return early, full & ~(early ^ late)
        if addr in (ERR_INFO, ERR_VECTOR_LO, ERR_VECTOR_HI):
            info, vector = self.error_record(cycle)
            if addr == ERR_INFO:
                return info, full
            return (vector & WORD_MASK, full) if addr == ERR_VECTOR_LO else (vector >> 32, full)
        counts = {VECTOR_COUNT_LO: self.vector_count, RESULT_COUNT_LO: self.result_count,
                  FAIL_COUNT: self.fail_count, CAPTURE_COUNT: self.capture_count}
        if addr in counts or PIN_FAIL <= addr < PIN_FAIL + 4 * PINS:
            count = counts.get(addr) or self.pin_count[(addr - PIN_FAIL) >> 2]
            low, high = count.range_at(cycle)
            if addr in (VECTOR_COUNT_LO, RESULT_COUNT_LO):
                latch = self.hi_latch[addr + 4]
                latch.assign(cycle + 1, (low >> 32) & 0xFF)
            if low == high:
                return low & WORD_MASK, full
            return ("range", low, high), full
        if addr in self.hi_latch:
            return self.hi_latch[addr].at(cycle), full
        return None, 0

    def check_reads(self):
        for access in self.reads:
            expect, mask = self.register(access)
            if expect is None:
                continue
            if isinstance(expect, tuple):
                _, low, high = expect
                if not low <= access.rdata <= high:
                    self.differ(access.cycle, f"APB read of 0x{access.addr:04x}: "
                                              f"{access.rdata}, expected {low} to {high}")
                continue
            access.expect = expect
            access.mask = mask
            self.compare_read(access)


# ============================================================================
# Whole case
# ============================================================================
class Outcome:
    def __init__(self, name):
        self.name = name
        self.differences = []
        self.models = []

    # Figures of the targets
    def rate_gaps(self):
        gaps = cycles = vectors = 0
        for model in self.models:
            valid = model.levels["valid"]
            ready = model.levels["ready"]
            for run in model.runs:
                if run.end_taken is None or run.end_kind != "normal":
                    continue
                first = run.a + START_TO_VECTOR
                for cycle in range(first, run.end_taken + 1):
                    cycles += 1
                    if ready[cycle] and not valid[cycle]:
                        gaps += 1
                vectors += len(run.take_cycles)
        return gaps, cycles, vectors

    def latencies(self):
        found = []
        for model in self.models:
            for run in model.runs:
                found.extend(run.latencies)
        return found

    def run_lines(self):
        """One line per run, for reading what a case reached."""
        lines = []
        for model in self.models:
            for run in model.runs:
                decided = [verdict for verdict in run.verdicts if verdict[2] is not None]
                stop = "none"
                if run.stop_t is not None:
                    stop = f"{run.stop_t} ({'END pad' if run.stop_effective else 'no effect'}" \
                           f"{', in a wait' if run.stop_waiting else ''})"
                errors = ",".join(f"{code}.{cause}" for _, code, cause, *_ in run.pulses)
                end = run.r if run.r is not None else run.e
                kind = (run.end_kind or "open") + (" in a wait" if run.end_waiting else "")
                lines.append(f"instance {model.index} start {run.a}: {kind} "
                             f"in {end}, {run.vnum} vectors, {run.results} results, "
                             f"{len(decided)} decisions, stop {stop}, errors {errors or 'none'}")
        return lines

    def fail_figures(self):
        figures = {"results": 0, "longest": 0, "failing": 0, "captured": 0, "matched": 0,
                   "counted": 0}
        for model in self.models:
            reads = [access.rdata for access in model.reads if access.addr == FAIL_COUNT]
            figures["counted"] += reads[-1] if reads else 0
            cycles = sorted(model.trace.results)
            longest = streak = 0
            previous = None
            for cycle in cycles:
                streak = streak + 1 if previous is not None and cycle == previous + 1 else 1
                longest = max(longest, streak)
                previous = cycle
            figures["results"] += len(cycles)
            figures["longest"] = max(figures["longest"], longest)
            figures["failing"] += sum(1 for word, _ in model.trace.results.values()
                                      if word & 0xFF)
            figures["captured"] += model.capture_checked
            figures["matched"] += model.capture_matched
        return figures


def check_aligned(traces, outcome):
    first = sorted(traces[0].takes.items())
    second = sorted(traces[1].takes.items())
    for position in range(max(len(first), len(second))):
        one = first[position] if position < len(first) else None
        two = second[position] if position < len(second) else None
        if one != two:
            cycle = (one or two)[0]
            outcome.differences.append((cycle, f"instances not aligned at vector {position}: "
                                               f"{one} and {two}"))
            return


def evaluate(case_path, log_path):
    case = CaseInfo(case_path)
    traces, end = read_log(log_path)
    outcome = Outcome(case.name)
    for index in range(INSTANCES):
        model = InstanceModel(index, case, traces[index], end)
        model.simulate()
        outcome.models.append(model)
        outcome.differences.extend(model.differences)
    for check in case.checks:
        if check == ["aligned"]:
            check_aligned(traces, outcome)
        else:
            raise CaseError(f"unknown check {' '.join(check)}")
    outcome.differences.sort(key=lambda item: item[0])
    return outcome
