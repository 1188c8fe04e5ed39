# ============================================================================
# tmu_case.py : readers for top-level case and output files
# ============================================================================

import bisect
import re
from dataclasses import dataclass, field

DEFAULT_PERIOD_FS = 2_777_778
NUM_LINES = 3
NUM_TAPS = 256
NUM_CHANNELS = 16


def parse_number(text):
    return int(text, 0)


# ----------------------------------------------------------------------------
# Case file
# ----------------------------------------------------------------------------
@dataclass
class Command:
    at: int
    kind: str
    args: list
    line_no: int


@dataclass
class Case:
    name: str = ""
    coarse_w: int = 24
    hits_log2: int = 23
    seed: int = 1
    period: int = DEFAULT_PERIOD_FS
    window: int = 0
    offset: int = 0
    skew: int = 0
    taps: list = field(default_factory=lambda: [None] * NUM_LINES)
    osc: tuple = (0, 1, 1)
    pin_events: dict = field(default_factory=dict)
    commands: list = field(default_factory=list)
    end: int = 0
    pin_times: dict = field(default_factory=dict)
    pin_levels: dict = field(default_factory=dict)
    options: set = field(default_factory=set)

    def finish_pins(self):
        """Sort the pin events of every channel and keep only real changes."""
        for channel in range(NUM_CHANNELS):
            final = {}
            for time, level, _ in sorted(self.pin_events.get(channel, []), key=lambda e: (e[0], e[2])):
                final[time] = level
            times = []
            levels = []
            level = 0
            for time in sorted(final):
                if final[time] != level:
                    level = final[time]
                    times.append(time)
                    levels.append(level)
            self.pin_times[channel] = times
            self.pin_levels[channel] = levels

    def pin_level(self, channel, time):
        times = self.pin_times[channel]
        index = bisect.bisect_right(times, time) - 1
        return self.pin_levels[channel][index] if index >= 0 else 0


def read_case(path):
    case = Case()
    case.name = path.rsplit("/", 1)[-1].rsplit(".", 1)[0]
    order = 0
    with open(path) as handle:
        for line_no, raw in enumerate(handle, 1):
            # Checker options ride on comment lines that start with '#!'
            if raw.startswith("#!"):
                case.options.update(raw[2:].split())
                continue
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            key = words[0]
            if key == "build":
                case.coarse_w = parse_number(words[1])
                case.hits_log2 = parse_number(words[2])
            elif key == "seed":
                case.seed = parse_number(words[1])
            elif key == "period":
                case.period = parse_number(words[1])
            elif key == "window":
                case.window = parse_number(words[1])
            elif key == "offset":
                case.offset = parse_number(words[1])
            elif key == "skew":
                case.skew = parse_number(words[1])
            elif key == "tap":
                delays = [parse_number(w) for w in words[2:]]
                if len(delays) != NUM_TAPS:
                    raise ValueError(f"{path}:{line_no}: tap line needs {NUM_TAPS} delays")
                case.taps[parse_number(words[1])] = delays
            elif key == "osc":
                case.osc = tuple(parse_number(w) for w in words[1:4])
            elif key == "pin":
                channel = parse_number(words[1])
                case.pin_events.setdefault(channel, []).append(
                    (parse_number(words[2]), parse_number(words[3]), order))
                order += 1
            elif key == "at":
                case.commands.append(Command(parse_number(words[1]), words[2], words[3:], line_no))
            elif key == "end":
                case.end = parse_number(words[1])
            else:
                raise ValueError(f"{path}:{line_no}: unknown command '{key}'")
    if any(t is None for t in case.taps):
        raise ValueError(f"{path}: every line needs a tap command")
    case.finish_pins()
    return case


# ----------------------------------------------------------------------------
# Output file
# ----------------------------------------------------------------------------
@dataclass
class Output:
    beats: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    meta_tap: dict = field(default_factory=dict)
    meta_sync: dict = field(default_factory=dict)
    errors: list = field(default_factory=list)
    holds: list = field(default_factory=list)
    done: int = None


# Testbench errors of a read value or an irq_o sample that differ from the case
READ_ERROR = re.compile(r"^error apb read 0x[0-9a-f]+ in cycle \d+: data 0x[0-9a-f]{8} .*\(line (\d+)\)$")
IRQ_ERROR = re.compile(r"^error irq in cycle \d+ is ([01]), expected [01] \(case line (\d+)\)$")


def read_output(path):
    out = Output()
    if path is None:
        return out
    with open(path) as handle:
        for line_no, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            key = words[0]
            if key == "beat":
                out.beats.append((int(words[1]), int(words[2], 16), int(words[3])))
            elif key == "read":
                out.reads.append((int(words[1]), int(words[2], 16), int(words[3], 16), int(words[4])))
            elif key == "meta" and words[1] == "tap":
                out.meta_tap[(int(words[2]), int(words[3]), int(words[4]))] = int(words[5])
            elif key == "meta" and words[1] == "sync":
                out.meta_sync[(words[2], int(words[3]), int(words[4]))] = int(words[5])
            elif key == "hold":
                out.holds.append(int(words[1]))
            elif key == "error":
                out.errors.append(raw.strip())
            elif key == "done":
                out.done = int(words[1])
            else:
                out.errors.append(f"unparsed output line {line_no}: {raw.strip()}")
    return out


def irq_mismatches(out):
    """irq_o values that the testbench reported against the case, by case line."""
    seen = {}
    for text in out.errors:
        match = IRQ_ERROR.match(text)
        if match:
            seen[int(match.group(2))] = (int(match.group(1)), text)
    return seen


def split_records(beats):
    """Group accepted beats into records on tlast."""
    records = []
    current = []
    for cycle, data, last in beats:
        current.append((cycle, data))
        if last:
            records.append(current)
            current = []
    return records, current
