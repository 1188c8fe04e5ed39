# ============================================================================
# tg_case.py : case and log files of the timing generator
# ============================================================================
"""Readers and a writer for the timing generator's case and log files.

Both files are text, whitespace-separated, one item per line. '#' starts a
comment. Numbers are decimal unless written 0x..., except the log fields
that are always hexadecimal (ADDR, WDATA, RDATA of apb lines and WORD of
take and res lines), which are read as hexadecimal with or without 0x.

API:
    parse_case(path) -> Case       lists of the case commands
    parse_log(path)  -> Log        lists of the log items
    write_case(case, path)         the inverse of parse_case
    FormatError                    raised on any line that does not parse
"""

import os
from dataclasses import dataclass, field

INSTANCES = 2
PINS = 8
CHANNELS = 6
LANES = 2


class FormatError(Exception):
    """A line of a case or log file that does not parse, or a missing item."""


# ----------------------------------------------------------------------------
# Numbers
# ----------------------------------------------------------------------------
def number(text):
    """Decimal, or hexadecimal when written 0x..."""
    lower = text.lower()
    if lower.startswith(("0x", "-0x")):
        return int(lower, 16)
    return int(lower, 10)


def hex_number(text):
    """Hexadecimal, with or without 0x."""
    return int(text, 16)


# ----------------------------------------------------------------------------
# Case file
# ----------------------------------------------------------------------------
@dataclass
class Apb:
    """One APB transaction of a case. data and strb are 0 for a read."""
    instance: int
    cycle: int
    write: bool
    addr: int
    data: int = 0
    strb: int = 0


@dataclass
class Case:
    """Every command of a case file, in file order within each list.

    skew      {(instance, pin, channel): fs}
    device    [(instance, pin, fs, level)]
    reset     [(instance, cycle, length)]
    apb       [Apb]
    vec       [(instance, cycle, word)]
    start     [cycle]
    drop      [(instance, pin, lane, cycle)]
    spurious  [(instance, pin, lane, cycle, high, low, glitch)]
    """
    name: str = ""
    cycles: int = 0
    seed: int = 1
    jitter: int = 0
    skew: dict = field(default_factory=dict)
    device: list = field(default_factory=list)
    reset: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    vec: list = field(default_factory=list)
    start: list = field(default_factory=list)
    drop: list = field(default_factory=list)
    spurious: list = field(default_factory=list)

    def apb_of(self, instance):
        return [item for item in self.apb if item.instance == instance]

    def vec_of(self, instance):
        return [(cycle, word) for inst, cycle, word in self.vec if inst == instance]


def _check_instance(value, where):
    if not 0 <= value < INSTANCES:
        raise FormatError(f"{where}: instance {value} out of range")


def _check_pin(value, where, allow_reference=False):
    if allow_reference and value == -1:
        return
    if not 0 <= value < PINS:
        raise FormatError(f"{where}: pin {value} out of range")


def _fields(path):
    with open(path, encoding="ascii") as handle:
        for line_no, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].split()
            if text:
                yield f"{path}:{line_no}", text


def parse_case(path):
    """Read a case file into a Case. Raises FormatError on any bad line."""
    case = Case(name=os.path.splitext(os.path.basename(path))[0])
    seen_cycles = False
    for where, text in _fields(path):
        kind, args = text[0], text[1:]
        try:
            values = [number(arg) for arg in args if arg not in ("W", "R")]
        except ValueError as error:
            raise FormatError(f"{where}: {error}") from None
        arity = {
            "cycles": 1, "seed": 1, "jitter": 1, "skew": 4, "device": 4,
            "reset": 3, "vec": 3, "start": 1, "drop": 4, "spurious": 7,
        }
        if kind == "apb":
            if len(args) < 3 or args[2] not in ("W", "R"):
                raise FormatError(f"{where}: apb needs W or R")
            write = args[2] == "W"
            if len(args) != (6 if write else 4):
                raise FormatError(f"{where}: apb has {len(args)} fields")
            _check_instance(values[0], where)
            if write:
                case.apb.append(Apb(values[0], values[1], True, values[2], values[3], values[4]))
            else:
                case.apb.append(Apb(values[0], values[1], False, values[2]))
            continue
        if kind not in arity or len(values) != arity[kind] or len(values) != len(args):
            raise FormatError(f"{where}: cannot parse '{' '.join(text)}'")
        if kind == "cycles":
            case.cycles = values[0]
            seen_cycles = True
        elif kind == "seed":
            case.seed = values[0]
        elif kind == "jitter":
            case.jitter = values[0]
        elif kind == "skew":
            _check_instance(values[0], where)
            _check_pin(values[1], where)
            if not 0 <= values[2] < CHANNELS:
                raise FormatError(f"{where}: channel {values[2]} out of range")
            case.skew[(values[0], values[1], values[2])] = values[3]
        elif kind == "device":
            _check_instance(values[0], where)
            _check_pin(values[1], where)
            case.device.append(tuple(values))
        elif kind == "reset":
            _check_instance(values[0], where)
            case.reset.append(tuple(values))
        elif kind == "vec":
            _check_instance(values[0], where)
            case.vec.append(tuple(values))
        elif kind == "start":
            case.start.append(values[0])
        elif kind == "drop":
            _check_instance(values[0], where)
            case.drop.append(tuple(values))
        elif kind == "spurious":
            _check_instance(values[0], where)
            case.spurious.append(tuple(values))
    if not seen_cycles:
        raise FormatError(f"{path}: no cycles line")
    return case


def write_case(case, path):
    """Write a Case in the layout that parse_case reads."""
    lines = [f"cycles {case.cycles}", f"seed {case.seed}", f"jitter {case.jitter}"]
    for (instance, pin, channel), fs in sorted(case.skew.items()):
        lines.append(f"skew {instance} {pin} {channel} {fs}")
    lines += ["device {} {} {} {}".format(*item) for item in case.device]
    lines += ["reset {} {} {}".format(*item) for item in case.reset]
    for item in case.apb:
        if item.write:
            lines.append(f"apb {item.instance} {item.cycle} W 0x{item.addr:04x} "
                         f"0x{item.data:08x} {item.strb}")
        else:
            lines.append(f"apb {item.instance} {item.cycle} R 0x{item.addr:04x}")
    lines += [f"vec {instance} {cycle} 0x{word:08x}" for instance, cycle, word in case.vec]
    lines += [f"start {cycle}" for cycle in case.start]
    lines += ["drop {} {} {} {}".format(*item) for item in case.drop]
    lines += ["spurious {} {} {} {} {} {} {}".format(*item) for item in case.spurious]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Log file
# ----------------------------------------------------------------------------
@dataclass
class ApbLog:
    """One completed APB access: cycle is the access phase with PREADY high."""
    instance: int
    cycle: int
    write: bool
    addr: int
    wdata: int
    strb: int
    rdata: int
    err: int


@dataclass
class Log:
    """Every item of a log file, in file order within each list.

    apb    [ApbLog]
    take   [(instance, cycle, word)]
    start  [cycle]
    rst    [(instance, cycle, value)]
    ret    [(instance, cycle, pin, lane, high, low, glitch)]
    ev     [(instance, cycle, pin, channel, code, action)]
    ref    [(instance, cycle, code, action)]
    res    [(instance, cycle, word, last)]
    trig   [(instance, cycle)]
    fix    [(instance, cycle, value)]
    irq    [(instance, cycle, value)]
    edge   [(instance, pin, channel, fs)], pin -1 for the reference channel
    fail   [text], errors that the testbench reported itself
    end    last cycle, None when the end line is missing
    """
    apb: list = field(default_factory=list)
    take: list = field(default_factory=list)
    start: list = field(default_factory=list)
    rst: list = field(default_factory=list)
    ret: list = field(default_factory=list)
    ev: list = field(default_factory=list)
    ref: list = field(default_factory=list)
    res: list = field(default_factory=list)
    trig: list = field(default_factory=list)
    fix: list = field(default_factory=list)
    irq: list = field(default_factory=list)
    edge: list = field(default_factory=list)
    fail: list = field(default_factory=list)
    end: int = None

    def of(self, kind, instance):
        """Items of one kind and instance, without the instance field."""
        return [item[1:] for item in getattr(self, kind) if item[0] == instance]


_LOG_ARITY = {
    "take": 3, "start": 1, "rst": 3, "ret": 7, "ev": 6, "ref": 4,
    "res": 4, "trig": 2, "fix": 3, "irq": 3, "edge": 4, "end": 1,
}


def parse_log(path):
    """Read a log file into a Log. Raises FormatError on any bad line."""
    log = Log()
    for where, text in _fields(path):
        kind, args = text[0], text[1:]
        if log.end is not None:
            raise FormatError(f"{where}: item after the end line")
        if kind == "fail":
            log.fail.append(" ".join(args))
            continue
        try:
            if kind == "apb":
                if len(args) != 8 or args[2] not in ("W", "R"):
                    raise FormatError(f"{where}: cannot parse '{' '.join(text)}'")
                item = ApbLog(number(args[0]), number(args[1]), args[2] == "W",
                              hex_number(args[3]), hex_number(args[4]), number(args[5]),
                              hex_number(args[6]), number(args[7]))
                _check_instance(item.instance, where)
                log.apb.append(item)
                continue
            if kind not in _LOG_ARITY or len(args) != _LOG_ARITY[kind]:
                raise FormatError(f"{where}: cannot parse '{' '.join(text)}'")
            if kind in ("take", "res"):
                values = (number(args[0]), number(args[1]), hex_number(args[2]))
                values += tuple(number(arg) for arg in args[3:])
            else:
                values = tuple(number(arg) for arg in args)
        except ValueError as error:
            raise FormatError(f"{where}: {error}") from None
        if kind == "end":
            log.end = values[0]
        elif kind == "start":
            log.start.append(values[0])
        else:
            _check_instance(values[0], where)
            if kind in ("ret", "ev"):
                _check_pin(values[2], where)
            if kind == "edge":
                _check_pin(values[1], where, allow_reference=True)
            getattr(log, kind).append(values)
    return log
