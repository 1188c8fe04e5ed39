#!/usr/bin/env python3
# ============================================================================
# gen_cases.py : generator of the pattern sequencer case files
# ============================================================================

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CASE_DIR = os.path.join(HERE, "cases")
TOOL = "dv/ps/tests/gen_cases.py"
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from ps_model import CaseError, Executor  # noqa: E402

# ============================================================================
# Constants
# ============================================================================
NEXT, LOOP, ENDLOOP, JUMP, CALL, RETURN, MATCH, ENDMATCH, END = range(9)

# Pin codes of the timing generator
D0, D1, CL, CH, CM, MASK, KEEP = range(7)

# Registers
ID              = 0x0000
CTRL            = 0x0004
CONFIG          = 0x0008
START_ADDR      = 0x000C
PAD_SET         = 0x0010
STATUS          = 0x0014
IRQ_EN          = 0x0018
IRQ_FLAGS       = 0x001C
ERR_INFO        = 0x0020
ERR_VECTOR_LO   = 0x0024
ERR_VECTOR_HI   = 0x0028
VECTOR_COUNT_LO = 0x002C
VECTOR_COUNT_HI = 0x0030
RESULT_COUNT_LO = 0x0034
RESULT_COUNT_HI = 0x0038
FAIL_COUNT      = 0x003C
CAPTURE_COUNT   = 0x0040
PIN_FAIL        = 0x0060
CAPTURE         = 0x4000
PATTERN         = 0x8000

START           = 0x1
ABORT           = 0x2
STOP_ON_FAIL    = 0x1
LOCAL           = 0x2
SYNC            = 0x0
RUNNING         = 0x1
IRQ_ALL         = 0x7F

# Timing generator model
T               = 0x10000
LATENCY_PLAIN   = 6
LATENCY_COMPARE = 18

# Upper bounds of APB transfer costs, used to place timed commands
APB_FIRST       = 8
REG_COST        = 2
MEM_COST        = 6
POLL_MARGIN     = 200
TG_START_DELAY  = 21    # START setup to TG start, the FIFO full at P = T


# ============================================================================
# Program lines
# ============================================================================
def codes(*pins):
    """Pin codes of pins 0 to 7; missing pins drive 0."""
    value = 0
    for pin, code in enumerate(pins):
        value |= code << (3 * pin)
    return value


DRIVE       = codes(D0, D1, D0, D1, D1, D0, D1, D0)
DRIVE_ALT   = codes(D1, D0, D1, D0, D0, D1, D0, D1)
COMPARE0    = codes(CL, D1, D0, D1, D0, D1, D0, D1)
COMPARE_ALL = codes(CL, CH, CM, CL, CH, CM, CL, CH)


def encode(op=NEXT, code=DRIVE, tset=0, trig=0, repeat=0, arg=0, reserved=0):
    return (code | tset << 24 | reserved << 30 | trig << 31 | op << 32 | repeat << 36 |
            arg << 48)


class Program:
    def __init__(self, base=0):
        self.lines = {}
        self.at = base & 0xFFF

    def put(self, op=NEXT, code=DRIVE, tset=0, trig=0, repeat=0, arg=0, reserved=0, at=None):
        addr = self.at if at is None else at & 0xFFF
        self.lines[addr] = encode(op, code, tset, trig, repeat, arg, reserved)
        self.at = (addr + 1) & 0xFFF
        return addr

    def align(self, position, code=DRIVE):
        while self.at % 4 != position:
            self.put(code=code)

    def patch(self, addr, arg):
        line = self.lines[addr]
        self.lines[addr] = (line & ((1 << 48) - 1)) | arg << 48

    def read(self, line):
        if line not in self.lines:
            raise CaseError(f"line {line} not written")
        return self.lines[line]


def bound(program, start, limit=400_000):
    """Vectors and match iterations of a run in which every match iteration
    fails, an upper bound used to size the case."""
    executor = Executor(program.read, start, 0)
    vectors = iterations = 0
    while vectors < limit:
        item = executor.next()
        vectors += 1
        if item.last:
            return vectors, iterations
        if executor.waiting:
            iterations += 1
            executor.decide(False)
    raise CaseError(f"program from line {start} sends more than {limit} vectors")


# ============================================================================
# Case file
# ============================================================================
class Case:
    def __init__(self, name, purpose, seed=1, sync="and"):
        self.name = name
        self.purpose = purpose
        self.seed = seed
        self.sync = sync
        self.settings = []
        self.checks = []
        self.commands = [[], []]
        self.clock = [APB_FIRST, APB_FIRST]
        self.loaded = [{}, {}]
        self.manual = [False, False]
        self.period = [T, T]
        self.ready = [100, 100]
        self.latency = [LATENCY_COMPARE, LATENCY_COMPARE]

    # Settings of the TG and device models and of the case
    def set(self, text):
        self.settings.append(text)

    def check(self, text):
        self.checks.append(f"#check {text}")

    def tg(self, inst, auto=16, period=None, ready=None, latency=None, underrun=None,
           manual=False):
        """Auto-started TG models start only together in gate mode and, so a
        manual model is armed and started by each START instead."""
        self.manual[inst] = manual
        if not manual:
            self.set(f"tg_auto {inst} {auto}")
        if period is not None:
            self.period[inst] = max(period.values()) if isinstance(period, dict) else period
            sets = period if isinstance(period, dict) else {tset: period for tset in range(64)}
            for tset, value in sorted(sets.items()):
                self.set(f"tg_period {inst} {tset} 0x{value:x}")
        if ready is not None:
            self.ready[inst] = ready
            self.set(f"tg_ready {inst} {ready}")
        if latency is not None:
            self.latency[inst] = max(latency[0], latency[1]) + latency[2]
            self.set(f"tg_latency {inst} {latency[0]} {latency[1]} {latency[2]}")
        if underrun is not None:
            self.set(f"tg_underrun {inst} {underrun}")

    # APB commands, each at or after a case cycle
    def note(self, inst, text):
        self.commands[inst].append(f"# {text}")

    def _command(self, inst, text, cost, at, timed=False):
        """Untimed commands follow the previous one at once. The clock is an
        upper bound of when the master is free, so a timed command placed
        at it starts exactly there."""
        cycle = self.clock[inst] if at is None else at
        self.clock[inst] = max(self.clock[inst], cycle) + cost
        self.commands[inst].append(text.format(cycle=cycle if timed or at is not None else 0))
        return cycle

    def write(self, inst, addr, data, strb=15, at=None):
        cost = MEM_COST if addr >= CAPTURE else REG_COST
        return self._command(inst, f"apb {inst} {{cycle}} W 0x{addr:04x} 0x{data:08x} {strb}",
                             cost, at)

    def read(self, inst, addr, at=None):
        cost = MEM_COST if addr >= CAPTURE else REG_COST
        return self._command(inst, f"apb {inst} {{cycle}} R 0x{addr:04x}", cost, at)

    def poll(self, inst, addr, mask, value, budget, at=None):
        return self._command(inst, f"poll {inst} {{cycle}} 0x{addr:04x} 0x{mask:08x} "
                                   f"0x{value:08x}", budget + POLL_MARGIN, at)

    def wait(self, inst, cycles):
        self.clock[inst] += cycles

    def sync_clocks(self, margin=4):
        both = max(self.clock) + margin
        self.clock = [both, both]
        return both

    # Program and run steps
    def program(self, inst, program):
        for line, value in sorted(program.lines.items()):
            if self.loaded[inst].get(line) == value:
                continue
            self.write(inst, PATTERN + 8 * line, value & 0xFFFF_FFFF)
            self.write(inst, PATTERN + 8 * line + 4, value >> 32)
            self.loaded[inst][line] = value

    def setup(self, inst, start=0, pad_set=0, config=LOCAL, irq_en=IRQ_ALL):
        self.write(inst, CONFIG, config)
        self.write(inst, START_ADDR, start)
        self.write(inst, PAD_SET, pad_set)
        self.write(inst, IRQ_EN, irq_en)

    def start(self, inst, at=None):
        at = self.clock[inst] if at is None else at
        if self.manual[inst]:
            self.set(f"tg_arm {inst} {at}")
            self.set(f"tg_start {inst} {at + TG_START_DELAY}")
        return self.write(inst, CTRL, START, at=at)

    def budget(self, inst, program, start, extra=0):
        vectors, iterations = bound(program, start)
        scale = self.period[inst] / T * 100 / self.ready[inst]
        latency = max(self.latency)
        return int(1.25 * (vectors * scale + iterations * (latency + 40)) + latency + 100 +
                   extra)

    def wait_idle(self, inst, budget):
        self.poll(inst, STATUS, RUNNING, 0, budget)

    def readback(self, inst, entries=4, clear=True):
        for addr in (STATUS, IRQ_FLAGS, ERR_INFO, ERR_VECTOR_LO, ERR_VECTOR_HI,
                     VECTOR_COUNT_LO, VECTOR_COUNT_HI, RESULT_COUNT_LO, RESULT_COUNT_HI,
                     FAIL_COUNT, CAPTURE_COUNT):
            self.read(inst, addr)
        for pin in range(8):
            self.read(inst, PIN_FAIL + 4 * pin)
        for entry in range(entries):
            self.read(inst, CAPTURE + 8 * entry)
            self.read(inst, CAPTURE + 8 * entry + 4)
        if clear:
            self.write(inst, IRQ_FLAGS, IRQ_ALL)

    def run(self, inst, program, start=0, pad_set=0, config=LOCAL, entries=4, note=None,
            extra=0, irq_en=IRQ_ALL):
        if note:
            self.note(inst, note)
        self.program(inst, program)
        self.setup(inst, start, pad_set, config, irq_en)
        self.start(inst)
        self.wait_idle(inst, self.budget(inst, program, start, extra))
        self.readback(inst, entries)

    def run_both(self, programs, start=0, pad_set=0, configs=(SYNC, SYNC), entries=4,
                 note=None, extra=0):
        """Both instances started in one cycle."""
        starts = start if isinstance(start, tuple) else (start, start)
        for inst in (0, 1):
            if note:
                self.note(inst, note)
            self.program(inst, programs[inst])
            self.setup(inst, starts[inst], pad_set, configs[inst])
        at = self.sync_clocks()
        budget = max(self.budget(inst, programs[inst], starts[inst], extra) for inst in (0, 1))
        for inst in (0, 1):
            self.start(inst, at=at)
            self.wait_idle(inst, budget)
            self.readback(inst, entries)
        return at

    def render(self):
        cycles = max(self.clock) + 400
        lines = [f"# {self.name}.case : generated by {TOOL}, do not edit"]
        lines += [f"# {line}" for line in self.purpose]
        lines += self.checks
        lines += ["", f"cycles {cycles}", f"seed {self.seed}", f"sync {self.sync}", ""]
        lines += self.settings
        for inst in (0, 1):
            if self.commands[inst]:
                lines.append("")
                lines += self.commands[inst]
        return "\n".join(lines) + "\n"


# ============================================================================
# Program fragments
# ============================================================================
def straight(program, count, code=DRIVE, tset=0, repeat=0):
    for index in range(count):
        program.put(code=code if index % 2 == 0 else DRIVE_ALT if code == DRIVE else code,
                    tset=tset, repeat=repeat)


def match_block(program, iterations, tset, position=None, body_lines=0, repeat=0):
    """MATCH, a body of compares of pin 0 in timing set tset, ENDMATCH."""
    if position is not None:
        program.align(position)
    program.put(MATCH, arg=iterations - 1)
    for _ in range(body_lines):
        program.put(code=COMPARE0, tset=tset)
    return program.put(ENDMATCH, code=COMPARE0, tset=tset, repeat=repeat)


# ============================================================================
# Directed cases: operations and positions
# ============================================================================
def case_op_positions():
    case = Case("ps_op_positions", [
        "Every operation at every word position. Run p places LOOP, ENDLOOP, CALL,",
        "RETURN, JUMP, MATCH, ENDMATCH and END at position p of their words, and",
        "jumps from position p to every position. The match passes at its third",
        "iteration through a status pin of timing set 5, four compares each."])
    case.tg(0)
    case.set("dev_status 0 0 5 9")
    for position in range(4):
        base = 0x100 * (position + 1)
        program = Program(base)
        program.align(position)
        loop = program.put(LOOP, arg=2, code=COMPARE_ALL)
        straight(program, 2)
        program.align(position)
        program.put(ENDLOOP, code=DRIVE_ALT)
        program.align(position)
        call = program.put(CALL, code=DRIVE)
        program.align(position)
        # Jumps from position p to each position q
        for target in range(4):
            jump = program.put(JUMP, code=DRIVE_ALT)
            program.put(op=0xF)       # skipped
            program.put(op=0x9)       # skipped
            program.align(target)
            program.patch(jump, program.at)
            program.put(code=DRIVE)
            program.align(position)
        match_block(program, 6, 5, position=position, body_lines=3)
        program.align(position)
        program.put(END, code=DRIVE_ALT)
        # One-line subroutine at position p, then one of three lines
        program.at = (program.at + 8) & ~3 | position
        program.patch(call, program.at)
        inner = program.put(CALL, code=COMPARE_ALL)
        program.put(RETURN, code=DRIVE)
        program.at = (program.at + 4) & ~3 | position
        program.patch(inner, program.at)
        program.put(RETURN, code=DRIVE_ALT)
        assert loop % 4 == position
        case.run(0, program, start=base + position, pad_set=position + 1,
                 note=f"operations at position {position}")
    return case


def case_one_line_bodies():
    case = Case("ps_one_line_bodies", [
        "Loop, subroutine and match bodies of one line, at every position, with the",
        "LOOP line at position 3 so that its one-line body is position 0 of the next",
        "word. The first match passes at its second iteration, the others at",
        "their first."])
    case.tg(0)
    case.set("dev_status 0 0 7 2")
    program = Program(0x40)
    for position in range(4):
        program.align(position)
        program.put(LOOP, arg=3, code=COMPARE_ALL)
        program.put(ENDLOOP, code=DRIVE_ALT, repeat=1)
        program.align(position)
        program.put(LOOP, arg=0)
        program.put(ENDLOOP, code=DRIVE_ALT)
    calls = []
    for position in range(4):
        program.align(position)
        calls.append(program.put(CALL))
    for position in range(4):
        program.align(position)
        program.put(MATCH, arg=4)
        program.put(ENDMATCH, code=COMPARE0, tset=7)
    program.put(END)
    for position, call in enumerate(calls):
        program.align((position + 1) % 4)
        program.patch(call, program.put(RETURN, code=DRIVE_ALT, repeat=position))
    case.run(0, program, start=0x40)
    return case


def case_nested_loops():
    case = Case("ps_nested_loops", [
        "Four nested loops whose ENDLOOP lines are consecutive, once on positions",
        "0 to 3 of one word and once across a word boundary, followed by a loop",
        "of 1,024 iterations around a one-line body."])
    case.tg(0)
    for first in (0, 2):
        program = Program(0x200 + 0x40 * first)
        for arg in (1, 2, 1, 2):
            program.put(LOOP, arg=arg, code=COMPARE_ALL)
        straight(program, 1)
        program.align(first)
        for index in range(4):
            program.put(ENDLOOP, code=DRIVE_ALT if index % 2 else DRIVE, trig=index == 3)
        program.put(LOOP, arg=0xFFFF >> 6)
        program.put(ENDLOOP)
        program.put(END)
        case.run(0, program, start=0x200 + 0x40 * first, note=f"ENDLOOP lines from position "
                                                                f"{first}")
    return case


def case_call_return():
    case = Case("ps_call_return", [
        "Calls four deep with each RETURN on the line after its CALL, one-line",
        "subroutines at every position, and a CALL to the next line. The last",
        "comes back to the called line and reaches RETURN with nothing open, a",
        "pattern error of cause 6."])
    case.tg(0)
    program = Program(0x300)
    first = program.put(CALL, code=COMPARE_ALL)
    program.put(END)
    program.at = 0x311
    program.patch(first, program.at)
    second = program.put(CALL)
    program.put(RETURN, code=DRIVE_ALT)
    third = program.put(CALL)
    program.put(RETURN, repeat=2)
    program.patch(second, third)
    program.at = 0x322
    program.patch(third, program.at)
    fourth = program.put(CALL, trig=1)
    program.put(RETURN)
    program.at = 0x333
    program.patch(fourth, program.put(RETURN, code=DRIVE_ALT))
    case.run(0, program, start=0x300, note="calls four deep")

    program = Program(0x380)
    for position in range(4):
        program.align(position)
        call = program.put(CALL, code=COMPARE_ALL)
        program.patch(call, call + 1)
        program.put(code=DRIVE_ALT)
    program.put(RETURN)
    case.run(0, program, start=0x380, note="calls of the next line, ending in a pattern error")
    return case


def case_endloop_endmatch():
    case = Case("ps_endloop_endmatch", [
        "ENDLOOP on the line before ENDMATCH, so a loop closes and the match",
        "iteration ends on consecutive lines, with a loop of one line inside the",
        "match body. Pin 0 of set 9 passes from its seventh compare, so the match",
        "passes in its fourth iteration (two compares per iteration). The status",
        "rule counts from the start of each TG run."])
    case.tg(0)
    case.set("dev_status 0 0 9 7")
    for position in range(4):
        program = Program(0x400 + 0x20 * position)
        program.align(position)
        program.put(MATCH, arg=9)
        program.put(LOOP, arg=1)
        program.put(ENDLOOP, code=COMPARE0, tset=9)
        program.put(ENDMATCH, code=DRIVE_ALT)
        program.put(END)
        case.run(0, program, start=0x400 + 0x20 * position + position,
                 note=f"MATCH at position {position}")
    return case


def case_repeat_trig():
    case = Case("ps_repeat_trig", [
        "Repeats and TRIG on every control line, and bit 30 written as one in",
        "stored lines, which is read back as written and never sent."])
    case.tg(0)
    program = Program(0x500)
    program.put(LOOP, arg=1, trig=1, repeat=2, reserved=1)
    program.put(CALL, trig=1, repeat=1, code=DRIVE_ALT)
    program.put(ENDLOOP, trig=1, repeat=3, reserved=1)
    program.put(MATCH, trig=1, repeat=2, arg=2)
    program.put(ENDMATCH, trig=1, repeat=3, code=COMPARE_ALL)
    jump = program.put(JUMP, trig=1, repeat=1)
    program.put(op=0xC)
    program.patch(jump, program.put(END, trig=1, repeat=5, code=COMPARE_ALL, reserved=1))
    program.at = 0x513
    program.patch(0x501, program.put(RETURN, trig=1, repeat=4, code=DRIVE_ALT))
    case.run(0, program, start=0x500)
    for line in (0x500, 0x502, 0x507):
        case.read(0, PATTERN + 8 * line)
        case.read(0, PATTERN + 8 * line + 4)
    return case


# ============================================================================
# Directed cases: pattern errors
# ============================================================================
def error_program(cause, position, base):
    """A program that sends some vectors and then reaches a line with the
    given pattern error at the given word position."""
    program = Program(base)
    program.put(code=COMPARE_ALL, repeat=2)
    kind = position % 3
    if cause == 0:
        program.align(position)
        program.put(op=9 + (position * 2 + base) % 7, repeat=3)
        return program
    if cause == 1:
        for _ in range(4):
            program.put(LOOP, arg=1)
        program.align(position)
        program.put(LOOP)
        return program
    if cause == 2:
        at = program.put(CALL)
        for _ in range(3):
            program.at = (program.at + 5) & 0xFFF
            program.patch(at, program.at)
            at = program.put(CALL, code=DRIVE_ALT)
        program.at = (program.at + 6) & 0xFFF
        program.align(position)
        program.patch(at, program.at)
        program.put(CALL)
        return program
    if cause == 3:
        program.put(MATCH, arg=3)
        program.put(code=COMPARE0)
        program.align(position)
        program.put(MATCH)
        return program
    if cause == 4:
        program.put(MATCH, arg=3)
        program.put(LOOP, arg=1)
        program.put(ENDLOOP, code=COMPARE0)
        program.align(position)
        program.put(END)
        return program
    closers = {5: ENDLOOP, 6: RETURN, 7: ENDMATCH}
    openers = {5: [None, CALL, MATCH], 6: [None, LOOP, MATCH], 7: [None, LOOP, CALL]}
    opener = openers[cause][kind]
    if opener == CALL:
        call = program.put(CALL)
        program.at = (program.at + 3) & 0xFFF
        program.patch(call, program.at)
    elif opener is not None:
        program.put(opener, arg=2)
    program.put(code=DRIVE_ALT, repeat=1)
    program.align(position)
    program.put(closers[cause])
    return program


def case_pattern_error(cause):
    what = ["a reserved operation", "a fifth LOOP", "a fifth CALL", "MATCH in a match body",
            "END in a match body", "ENDLOOP with nothing, a call or the match innermost",
            "RETURN with nothing, a loop or the match innermost",
            "ENDMATCH with nothing, a loop or a call innermost"][cause]
    case = Case(f"ps_perr_cause{cause}", sync="loop", purpose=[
        f"Pattern error of cause {cause}, {what}, at every word position. Every",
        "vector before the line is sent with its repeats and an END pad replaces",
        "the line. Instance 1 reaches the same errors in sync mode, with its own",
        "verdict and stop as its decision and stop inputs."])
    for inst in (0, 1):
        case.tg(inst)
    for position in range(4):
        base = 0x600 + 0x40 * position
        program = error_program(cause, position, base)
        case.run(0, program, start=base, pad_set=10 + position,
                 note=f"error at position {position}")
        case.run(1, program, start=base, pad_set=20 + position, config=SYNC,
                 note=f"error at position {position}")
    return case


def case_review_4():
    case = Case("ps_review_4", [
        "Design review, pattern sequencer finding 4: line 0 is NEXT with REPEAT",
        "4095 and line 1 holds a reserved operation. All 4096 vectors of line 0 are",
        "sent before the END pad, whose vector number 4096 is recorded."])
    case.tg(0)
    program = Program(0)
    program.put(code=COMPARE_ALL, repeat=4095)
    program.put(op=0xB)
    case.run(0, program)
    program = Program(0x10)
    program.put(LOOP, arg=2)
    program.put(code=DRIVE_ALT, repeat=4095, trig=1)
    program.put(ENDLOOP)
    program.put(op=0x9)
    case.run(0, program, start=0x10, note="the same error after a loop of long repeats")
    return case


# ============================================================================
# Directed cases: match loops
# ============================================================================
def case_match_found():
    case = Case("ps_match_found", [
        "Match loops of 6 iterations that pass in the first, the third and the",
        "last iteration, each through a status pin of its own timing set, one",
        "that passes in the fourth with STOP_ON_FAIL, and a match of 65,536",
        "iterations that passes in its second. Failing body vectors are never",
        "counted and never request a stop."])
    case.tg(0)
    for run, (tset, passes_at, config) in enumerate(((1, 1, LOCAL), (2, 3, LOCAL),
                                                     (3, 6, LOCAL), (5, 4, LOCAL | STOP_ON_FAIL))):
        case.set(f"dev_status 0 0 {tset} {(passes_at - 1) * 3 + 1}")
        program = Program(0x700 + 0x10 * run)
        program.put(code=COMPARE_ALL)
        match_block(program, 6, tset, body_lines=1, repeat=1)
        program.put(END, code=COMPARE_ALL)
        case.run(0, program, start=0x700 + 0x10 * run, config=config,
                 note=f"match at iteration {passes_at}" +
                 (" with STOP_ON_FAIL" if config & STOP_ON_FAIL else ""))
    case.set("dev_status 0 0 4 2")
    program = Program(0x740)
    program.put(MATCH, arg=0xFFFF)
    program.put(ENDMATCH, code=COMPARE0, tset=4)
    program.put(END)
    case.note(0, "match of 65,536 iterations")
    case.program(0, program)
    case.setup(0, 0x740)
    case.start(0)
    case.wait_idle(0, 2000)
    case.readback(0)
    return case


def case_match_timeout():
    case = Case("ps_match_timeout", [
        "Match loops of 4 iterations that never pass: without STOP_ON_FAIL the run",
        "goes on after the timeout, which is counted and captured, and with it the",
        "timeout requests a stop and an END pad follows the decision. In the first",
        "run a failing vector before the match is captured ahead of the timeout,",
        "and in the third it stops the run while the first iteration end is in",
        "flight, so its verdict waits undecided until the run ends."])
    case.tg(0)
    case.set("dev_status 0 0 6 1000")
    case.set("dev_status 0 7 8 2")
    notes = ("timeout", "timeout with STOP_ON_FAIL",
             "stop taken before the first iteration end result")
    for run, (config, tset) in enumerate(((LOCAL, 8), (LOCAL | STOP_ON_FAIL, 0),
                                          (LOCAL | STOP_ON_FAIL, 8))):
        program = Program(0x780 + 0x10 * run)
        program.put(code=COMPARE_ALL)
        program.put(code=codes(D0, D0, D0, D0, D0, D0, D0, CL), tset=tset)
        match_block(program, 4, 6, body_lines=2)
        straight(program, 6, code=COMPARE_ALL, repeat=1)
        program.put(END)
        case.run(0, program, start=0x780 + 0x10 * run, config=config, note=notes[run])
    return case


def case_review_1():
    case = Case("ps_review_1", [
        "Design review, pattern sequencer finding 1: every timing set at P = T, a",
        "match of 100 iterations around a one-line ENDMATCH body. The first run",
        "passes at iteration 30, the second fails all 100. The TG model flags an",
        "underrun and the checker any cycle without a vector."])
    case.tg(0, period=T)
    case.set("dev_status 0 0 1 30")
    case.set("dev_status 0 0 2 1000")
    for run, tset in enumerate((1, 2)):
        program = Program(0x800 + 0x10 * run)
        program.put(code=DRIVE)
        program.put(MATCH, arg=99)
        program.put(ENDMATCH, code=COMPARE0, tset=tset)
        straight(program, 4)
        program.put(END)
        case.run(0, program, start=0x800 + 0x10 * run, pad_set=tset,
                 note="pass at iteration 30" if run == 0 else "100 failing iterations")
    return case


# ============================================================================
# Directed cases: two instances
# ============================================================================
def sync_program(base, iterations, tset):
    program = Program(base)
    program.put(code=COMPARE_ALL, repeat=3)
    program.put(LOOP, arg=1)
    match_block(program, iterations, tset, body_lines=1)
    program.put(ENDLOOP, code=DRIVE_ALT)
    straight(program, 3, code=COMPARE_ALL)
    program.put(END)
    return program


def case_sync_latency():
    case = Case("ps_sync_latency", [
        "Two instances in sync mode run one program whose results arrive in",
        "different cycles: instance 1 has latencies of 10 and 30 clocks against 6",
        "and 18. Alone, instance 0 would pass at iteration 2 and instance 1 at",
        "iteration 3 of the first match loop, so the chip decision passes at 3.",
        "Both send the same vectors in the same cycles."])
    case.check("aligned")
    case.tg(0)
    case.tg(1, latency=(10, 30, 0))
    case.set("dev_status 0 0 3 2")
    case.set("dev_status 1 0 3 4")
    program = sync_program(0x900, 8, 3)
    case.run_both([program, program], start=0x900, pad_set=3)
    return case


def case_sync_ready():
    case = Case("ps_sync_ready", [
        "Two instances in sync mode at P = 2 T behind TG models that take vectors",
        "in 70 percent of cycles, each on its own random stream, and whose",
        "latencies differ by a random spread. Every decision waits for the later",
        "verdict. The pad counts differ, so the groups are not compared."])
    case.tg(0, period=2 * T, ready=70, latency=(6, 18, 3))
    case.tg(1, period=2 * T, ready=70, latency=(9, 25, 7))
    case.set("dev_status 0 0 3 3")
    case.set("dev_status 1 0 3 5")
    program = sync_program(0x940, 8, 3)
    case.run_both([program, program], start=0x940, pad_set=3)
    return case


def case_review_2():
    case = Case("ps_review_2", [
        "Design review, pattern sequencer finding 2. Instance 0 runs match loops in",
        "sync mode while instance 1 is idle, then while instance 1 runs in local",
        "mode. Then both run in sync mode and instance 1, the slower, ends inside",
        "its match loop by a TG error, by ABORT and by a reset, so instance 0",
        "decides alone from then on and never hangs."])
    case.tg(0, manual=True)
    case.tg(1, latency=(12, 28, 0), underrun=1, manual=True)
    case.set("dev_status 0 0 3 3")
    case.set("dev_status 1 0 3 1000")
    program = sync_program(0xA00, 5, 3)
    case.run(0, program, start=0xA00, config=SYNC, note="neighbour idle")

    slow = sync_program(0xA40, 50, 3)
    case.program(1, slow)
    case.setup(1, 0xA40, config=LOCAL)
    case.program(0, program)
    case.setup(0, 0xA00, config=SYNC)
    at = case.sync_clocks()
    case.start(1, at=at)
    case.start(0, at=at + 10)
    case.wait_idle(0, case.budget(0, program, 0xA00))
    case.readback(0)
    case.write(1, CTRL, ABORT, at=at + 400)
    case.set(f"tg_abort 1 {at + 402}")
    case.wait_idle(1, 100)
    case.readback(1)

    # Instance 1 ends in its match loop by a TG error, ABORT and reset
    for step, ending in enumerate(("error", "abort", "reset")):
        for inst in (0, 1):
            case.note(inst, f"instance 1 ends by {ending}")
            case.program(inst, slow)
            case.setup(inst, 0xA40, config=SYNC)
        at = case.sync_clocks(margin=60)
        for inst in (0, 1):
            case.start(inst, at=at)
        end = at + 300
        if ending == "error":
            case.set("tg_error 1 1000")
        elif ending == "abort":
            case.write(1, CTRL, ABORT, at=end)
            case.set(f"tg_abort 1 {end + 2}")
        else:
            case.set(f"reset 1 {end} 6")
            case.set(f"tg_reset 1 {end}")
        for inst in (0, 1):
            case.wait_idle(inst, case.budget(0, slow, 0xA40))
            case.readback(inst)
    return case


def case_sync_stop():
    case = Case("ps_sync_stop", [
        "Stop on fail in sync mode. Instance 1 has STOP_ON_FAIL and fails one",
        "vector, and the chip stop ends both instances inside a repeat with END",
        "pads in one cycle."])
    case.check("aligned")
    case.tg(0)
    case.tg(1)
    case.set("dev_fail 1 20 0x04")
    program = Program(0xB00)
    program.put(code=COMPARE_ALL, repeat=200)
    program.put(END)
    case.run_both([program, program], start=0xB00, configs=(SYNC, SYNC | STOP_ON_FAIL))
    return case


def case_sync_stop_wait():
    case = Case("ps_sync_stop_wait", [
        "Stop in a match wait: instance 0 waits for a decision in sync mode while",
        "instance 1, which runs no match and so holds the decision back, fails a",
        "vector with STOP_ON_FAIL. The chip stop ends instance 0 in its wait."])
    case.tg(0)
    case.tg(1)
    case.set("dev_fail 1 70 0x04")
    case.set("dev_status 0 0 3 1000")
    waiting = Program(0xB10)
    waiting.put(code=COMPARE_ALL, repeat=3)
    waiting.put(MATCH, arg=30)
    waiting.put(ENDMATCH, code=COMPARE0, tset=3)
    waiting.put(END)
    failing = Program(0xB20)
    failing.put(code=DRIVE, repeat=60)
    failing.put(code=COMPARE_ALL, repeat=40)
    failing.put(END)
    case.sync_clocks()
    case.run_both([waiting, failing], start=(0xB10, 0xB20), configs=(SYNC, SYNC | STOP_ON_FAIL),
                  note="stop during a match wait")
    return case


# ============================================================================
# Directed cases: stop, abort, errors and reset
# ============================================================================
def case_stop_local():
    case = Case("ps_stop_local", [
        "Stop on fail in local mode: in the middle of a long repeat, on the last",
        "vector before END, in the pads after a match timeout, with the port",
        "stalled by a ready hold around the stop at P = 2 T, and in a repeat",
        "followed by a line with a pattern error, which is then never recorded."])
    case.tg(0)
    case.set("dev_status 0 0 5 1000")
    for vector, pin in ((30, 4), (9, 5), (3, 6), (40, 7)):
        case.set(f"dev_fail 0 {vector} 0x{1 << pin:02x}")
    case.set("tg_period 0 12 0x20000")
    program = Program(0xC00)
    program.put(code=codes(D0, D0, D0, D0, CL), repeat=100)
    program.put(END)
    case.run(0, program, start=0xC00, config=LOCAL | STOP_ON_FAIL, note="stop in a repeat")
    program = Program(0xC10)
    program.put(code=DRIVE, repeat=8)
    program.put(END, code=codes(D0, D0, D0, D0, D0, CH))
    case.run(0, program, start=0xC10, config=LOCAL | STOP_ON_FAIL,
             note="fail on the END vector")
    program = Program(0xC20)
    program.put(MATCH, arg=2)
    program.put(ENDMATCH, code=COMPARE0, tset=5)
    straight(program, 20)
    program.put(END)
    case.run(0, program, start=0xC20, config=LOCAL | STOP_ON_FAIL,
             note="stop after a match timeout")
    program = Program(0xC30)
    program.put(code=codes(D0, D0, D0, D0, D0, D0, D0, CM), tset=12, repeat=200)
    program.put(END, tset=12)
    case.note(0, "stop with the port stalled, P = 2 T")
    case.program(0, program)
    case.setup(0, 0xC30, pad_set=12, config=LOCAL | STOP_ON_FAIL)
    at = case.start(0)
    case.set(f"tg_hold 0 {at + 100} 24")
    case.wait_idle(0, case.budget(0, program, 0xC30))
    case.readback(0)
    program = Program(0xC40)
    program.put(code=codes(D0, D0, D0, D0, CL), repeat=100)
    program.put(op=0xE)
    case.run(0, program, start=0xC40, config=LOCAL | STOP_ON_FAIL,
             note="stop while a line with a pattern error waits in the queue")
    return case


def long_program(base, code=COMPARE_ALL, tset=0):
    program = Program(base)
    program.put(LOOP, arg=20, tset=tset)
    program.put(code=code, repeat=200, tset=tset)
    program.put(ENDLOOP, code=DRIVE_ALT, tset=tset)
    program.put(END, tset=tset)
    return program


def case_abort():
    case = Case("ps_abort", [
        "ABORT in mid-run inside a long repeat, ABORT while idle (no effect), a",
        "CTRL write with both commands (PSLVERR), and ABORT in a match wait of",
        "instance 0, which waits in sync mode for the slower instance 1."])
    case.tg(0, underrun=1, manual=True)
    case.tg(1, latency=(10, 28, 0), manual=True)
    case.set("dev_status 0 0 3 1000")
    case.set("dev_status 1 0 3 1000")
    program = long_program(0xD00)
    case.program(0, program)
    case.setup(0, 0xD00)
    at = case.start(0)
    case.write(0, CTRL, ABORT, at=at + 150)
    case.set(f"tg_abort 0 {at + 152}")
    case.wait_idle(0, 10)
    case.readback(0)
    case.write(0, CTRL, ABORT)
    case.write(0, CTRL, START | ABORT)
    case.read(0, STATUS)
    case.wait(0, 60)

    waiting = Program(0xD10)
    waiting.put(code=COMPARE_ALL, repeat=3)
    waiting.put(MATCH, arg=30)
    waiting.put(ENDMATCH, code=COMPARE0, tset=3)
    waiting.put(END)
    for inst in (0, 1):
        case.program(inst, waiting)
        case.setup(inst, 0xD10, config=SYNC)
    at = case.sync_clocks()
    for inst in (0, 1):
        case.start(inst, at=at)
    case.write(0, CTRL, ABORT, at=at + 50)
    case.set(f"tg_abort 0 {at + 52}")
    for inst in (0, 1):
        case.wait_idle(inst, case.budget(1, waiting, 0xD10))
        case.readback(inst)
    return case


def case_tg_error_restart():
    case = Case("ps_tg_error_restart", sync="loop", purpose=[
        "A TG error result at P = T with vectors still in the tracker and in the",
        "output register ends the run at once, then a restart runs normally.",
        "Instance 1 does the same with an error on the last vector before END."])
    case.tg(0)
    case.tg(1)
    case.set("tg_error 0 40")
    case.set("tg_error 1 63")
    for inst in (0, 1):
        program = Program(0xE00)
        program.put(code=COMPARE_ALL, repeat=63)
        program.put(END)
        case.run(inst, program, start=0xE00, note="error run")
        case.wait(inst, 20)
        case.run(inst, program, start=0xE00, note="restart")
    return case


def case_review_5():
    case = Case("ps_review_5", sync="loop", purpose=[
        "Design review, pattern sequencer finding 5: at P = 1.5 T the output",
        "register mostly holds a vector that is not taken. A TG error ends the",
        "run, and the next run must start with its own vector 0 and pair every",
        "result. Instance 1 is aborted with its register full."])
    for inst in (0, 1):
        case.tg(inst, period=0x18000)
    case.set("tg_error 0 30")
    case.set("tg_underrun 1 1")
    program = Program(0xE40)
    program.put(code=COMPARE_ALL, repeat=80)
    program.put(END, code=DRIVE_ALT)
    second = Program(0xE50)
    second.put(code=DRIVE_ALT, trig=1, repeat=20)
    second.put(END, code=COMPARE_ALL)
    case.run(0, program, start=0xE40, note="TG error")
    case.wait(0, 20)
    case.run(0, second, start=0xE50, note="restart")
    case.program(1, program)
    case.setup(1, 0xE40)
    at = case.start(1)
    case.write(1, CTRL, ABORT, at=at + 60)
    case.set(f"tg_abort 1 {at + 62}")
    case.wait_idle(1, 10)
    case.readback(1)
    case.wait(1, 30)
    case.run(1, second, start=0xE50, note="restart")
    return case


def case_capture_entries():
    case = Case("ps_capture_entries", [
        "300 failing vectors fill the capture memory and overflow it, every entry",
        "is read back, then a run of 10 fails leaves the older entries above",
        "CAPTURE_COUNT in place."])
    case.tg(0)
    case.set("dev_rate 0 1000")
    program = Program(0xF00)
    program.put(code=COMPARE0, repeat=149)
    program.put(code=codes(D0, CL, CH), repeat=149)
    program.put(END)
    case.run(0, program, start=0xF00, entries=256)
    program = Program(0xF10)
    program.put(code=codes(D0, D0, D0, CM), repeat=9)
    program.put(END)
    case.run(0, program, start=0xF10, entries=16)
    return case


def case_idle_results():
    case = Case("ps_idle_results", [
        "After an ABORT the TG model goes on: it issues its queue, underruns and",
        "sends an error result, all while the sequencer is idle, which ignores",
        "them. Counts and flags read afterwards are those of the aborted run."])
    case.tg(0, underrun=1)
    program = long_program(0xF40)
    case.program(0, program)
    case.setup(0, 0xF40)
    at = case.start(0)
    case.write(0, CTRL, ABORT, at=at + 80)
    case.wait_idle(0, 10)
    case.wait(0, 80)
    case.readback(0)
    return case


def case_reset_midrun():
    case = Case("ps_reset_midrun", sync="loop", purpose=[
        "A reset of instance 0 in mid-run, with its TG model reset in the same",
        "cycle. The STATUS poll in progress completes in the first cycle PREADY is",
        "high after the reset, and every register reads its reset value. A run",
        "from the pattern memory as it was loaded follows. Instance 1 runs on.",
        "A second reset lands in a match wait, a third while idle."])
    case.tg(0)
    case.tg(1)
    case.set("dev_status 0 0 3 6")
    program = long_program(0x040, code=COMPARE_ALL)
    case.program(0, program)
    case.program(1, program)
    case.setup(0, 0x040)
    case.setup(1, 0x040)
    at = case.sync_clocks()
    case.start(0, at=at)
    case.start(1, at=at)
    case.set(f"reset 0 {at + 300} 5")
    case.set(f"tg_reset 0 {at + 300}")
    case.wait_idle(0, 400)
    case.readback(0, clear=False)
    for addr in (CONFIG, START_ADDR, PAD_SET, IRQ_EN):
        case.read(0, addr)
    case.wait_idle(1, case.budget(1, program, 0x040))
    case.readback(1)
    case.setup(0, 0x040)
    case.run(0, program, start=0x040, note="run from the kept pattern memory")

    match = Program(0x080)
    match.put(code=COMPARE_ALL)
    match_block(match, 20, 3, body_lines=2)
    match.put(END)
    case.program(0, match)
    case.setup(0, 0x080)
    at = case.start(0)
    case.set(f"reset 0 {at + 70} 1")
    case.set(f"tg_reset 0 {at + 70}")
    case.wait_idle(0, 200)
    case.read(0, STATUS)
    case.read(0, ERR_INFO)
    at = case.read(0, ID, at=case.clock[0])
    case.set(f"reset 0 {at + 20} 3")
    case.read(0, ID, at=at + 21)
    case.read(0, CONFIG)
    case.setup(0, 0x080)
    case.run(0, match, start=0x080, note="match run after the resets")
    return case


# ============================================================================
# Directed cases: APB
# ============================================================================
def case_apb_access():
    case = Case("ps_apb_access", [
        "APB access rules: reset values, unmapped and misaligned addresses, writes",
        "to read-only registers with and without strobes, byte strobes on every",
        "writable register and on pattern lines, the idle-only registers and",
        "memories while running, writes to counts while they change, START while",
        "running, both commands at once, count reads while running with the HI",
        "latch, and IRQ_FLAGS write-one-to-clear."])
    case.tg(0, period=3 * T)
    for addr in (ID, CTRL, CONFIG, START_ADDR, PAD_SET, STATUS, IRQ_EN, IRQ_FLAGS, ERR_INFO,
                 ERR_VECTOR_LO, ERR_VECTOR_HI, VECTOR_COUNT_LO, VECTOR_COUNT_HI,
                 RESULT_COUNT_LO, RESULT_COUNT_HI, FAIL_COUNT, CAPTURE_COUNT, PIN_FAIL + 28):
        case.read(0, addr)
    case.note(0, "unmapped and misaligned")
    for addr in (0x0044, 0x005C, 0x0080, 0x1000, 0x3FFC, 0x4800, 0x7FFC, 0x0009, 0x000E,
                 0x8002, 0x4001):
        case.read(0, addr)
        case.write(0, addr, 0xFFFF_FFFF)
        case.write(0, addr, 0xFFFF_FFFF, strb=0)
    case.note(0, "read-only registers and the capture memory")
    for addr in (ID, STATUS, ERR_INFO, VECTOR_COUNT_HI, RESULT_COUNT_LO, FAIL_COUNT,
                 CAPTURE_COUNT, PIN_FAIL + 12, CAPTURE + 8, CAPTURE + 0x7FC):
        case.write(0, addr, 0x1234_5678, strb=1)
        case.write(0, addr, 0x1234_5678, strb=0)
    case.note(0, "byte strobes")
    for addr, data in ((CONFIG, 0xFFFF_FFFF), (START_ADDR, 0xFFFF_FFFF),
                       (PAD_SET, 0xFFFF_FFFF), (IRQ_EN, 0xFFFF_FFFF)):
        for strb in (0x2, 0x1, 0xE, 0x0):
            case.write(0, addr, data ^ (strb * 0x1111_1111), strb=strb)
            case.read(0, addr)
        case.write(0, addr, 0)
        case.read(0, addr)
    for line in (0x123, 0x124, 0x125, 0x126):
        case.write(0, PATTERN + 8 * line, 0x0101_0101 * (line & 0xF))
        case.write(0, PATTERN + 8 * line + 4, 0x1111_1111 * (line & 0xF))
    for strb in (1, 2, 4, 8, 5, 0):
        case.write(0, PATTERN + 8 * 0x125 + 4 * (strb & 1), 0xA5C3_E1F0, strb=strb)
        for line in (0x124, 0x125, 0x126):
            case.read(0, PATTERN + 8 * line)
            case.read(0, PATTERN + 8 * line + 4)
    case.write(0, CTRL, 0)
    case.write(0, CTRL, START, strb=0)
    case.write(0, CTRL, START | ABORT)
    case.read(0, STATUS)

    case.note(0, "accesses while running")
    program = long_program(0x140)
    case.program(0, program)
    case.setup(0, 0x140, pad_set=7, irq_en=0)
    case.write(0, IRQ_FLAGS, IRQ_ALL)
    case.start(0)
    case.read(0, STATUS)
    for addr in (CONFIG, START_ADDR, PAD_SET, PATTERN, PATTERN + 0x804):
        case.write(0, addr, 0xFFFF_FFFF)
        case.write(0, addr, 0xFFFF_FFFF, strb=0)
        case.read(0, addr)
    case.read(0, CAPTURE)
    case.write(0, CTRL, START)
    case.write(0, CTRL, START | ABORT)
    case.write(0, IRQ_EN, IRQ_ALL)
    for addr in (STATUS, VECTOR_COUNT_LO, RESULT_COUNT_LO, FAIL_COUNT):
        case.write(0, addr, 0)
        case.read(0, addr)
    for _ in range(6):
        case.read(0, VECTOR_COUNT_HI)
        case.read(0, VECTOR_COUNT_LO)
        case.read(0, VECTOR_COUNT_HI)
        case.read(0, RESULT_COUNT_LO)
        case.read(0, RESULT_COUNT_HI)
        case.wait(0, 40)
    case.write(0, CTRL, ABORT)
    case.set("tg_underrun 0 1")
    case.wait_idle(0, 10)
    case.readback(0, clear=False)
    case.read(0, CAPTURE)

    case.note(0, "IRQ_FLAGS and the interrupt")
    done = Program(0x180)
    done.put(code=DRIVE, repeat=5)
    done.put(END)
    case.run(0, done, start=0x180, note="run with every enable clear", irq_en=0)
    case.run(0, done, start=0x180)
    case.write(0, IRQ_FLAGS, 0)
    case.write(0, IRQ_EN, 0x01)
    case.read(0, IRQ_FLAGS)
    case.run(0, done, start=0x180)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_FLAGS, 0x7E)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_FLAGS, 0x01, strb=2)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_FLAGS, 0x01)
    case.read(0, IRQ_FLAGS)
    return case


def case_irq_race():
    case = Case("ps_irq_race", [
        "IRQ_FLAGS.DONE cleared in a sweep of cycles across the end of a run, so",
        "one clear lands in the cycle the event sets the flag and the flag stays",
        "set. ABORT swept likewise across the END result, so the run ends normally",
        "when the END result comes in or before the ABORT cycle and by ABORT when",
        "it comes in the cycle after."])
    case.tg(0, underrun=1)
    program = Program(0x1C0)
    program.put(code=DRIVE, repeat=5)
    program.put(END, code=COMPARE_ALL)
    case.program(0, program)
    case.setup(0, 0x1C0)
    for offset in range(28, 44):
        case.write(0, IRQ_FLAGS, IRQ_ALL)
        at = case.start(0)
        case.write(0, IRQ_FLAGS, 0x01, at=at + offset)
        case.read(0, IRQ_FLAGS)
        case.wait_idle(0, 60)
        case.read(0, IRQ_FLAGS)
        case.wait(0, 30)
    for offset in range(28, 44):
        at = case.start(0)
        case.write(0, CTRL, ABORT, at=at + offset)
        case.wait_idle(0, 60)
        case.read(0, STATUS)
        case.read(0, RESULT_COUNT_LO)
        case.set(f"tg_abort 0 {at + offset + 3}")
        case.wait(0, 30)
    return case


def case_start_results():
    case = Case("ps_start_results", [
        "START swept across the results of an aborted run that the TG model still",
        "delivers at P = 8 T, so results arrive in the START cycle (ignored), in",
        "the cycle after with no vector (sequence error, cause 0) and after the",
        "first vector (sequence error on SEQ, cause 1). Then a run is aborted",
        "while the TG model is armed with six of its vectors, and the next run's",
        "END entry meets a result without the last flag (cause 2)."])
    case.tg(0, underrun=1)
    case.set(f"tg_period 0 1 0x{8 * T:x}")
    program = long_program(0x240, tset=1)
    case.program(0, program)
    for offset in range(8):
        case.note(0, f"START {offset} cycles after the run is idle")
        case.setup(0, 0x240, pad_set=1)
        at = case.start(0)
        case.write(0, CTRL, ABORT, at=at + 160)
        case.start(0, at=at + 162 + offset)
        case.wait_idle(0, 200)
        case.readback(0, entries=0)
        case.set(f"tg_abort 0 {at + 162 + offset + 200}")
        case.wait(0, 300)

    case.note(0, "aborted while the TG model is armed")
    short = Program(0x280)
    short.put(code=DRIVE_ALT, repeat=6)
    short.put(END, code=COMPARE_ALL)
    case.program(0, short)
    case.setup(0, 0x240)
    at = case.start(0)
    case.write(0, CTRL, ABORT, at=at + 10)
    case.setup(0, 0x280)
    case.start(0, at=at + 40)
    case.wait_idle(0, 200)
    case.readback(0, entries=0)
    return case


# ============================================================================
# Review cases 6 and 7
# ============================================================================
def case_review_6():
    case = Case("ps_review_6", [
        "Design review, pattern sequencer finding 6: word 0 holds LOOP, NEXT,",
        "ENDLOOP, NEXT, so the line after the LOOP segment is in the same word.",
        "The same at every start position of the LOOP."])
    case.tg(0)
    program = Program(0)
    program.put(LOOP, arg=2, code=COMPARE_ALL)
    program.put(code=DRIVE_ALT)
    program.put(ENDLOOP)
    program.put(code=COMPARE_ALL)
    program.put(END)
    case.run(0, program)
    for position in (1, 2, 3):
        program = Program(0x20 + position)
        program.put(LOOP, arg=1, code=COMPARE_ALL)
        program.put(code=DRIVE_ALT)
        program.put(ENDLOOP)
        program.put(code=COMPARE_ALL)
        program.put(END)
        case.run(0, program, start=0x20 + position, note=f"LOOP at position {position}")
    return case


def case_review_7():
    case = Case("ps_review_7", [
        "Design review, pattern sequencer finding 7: the 40-bit vector number. Two",
        "nested 65,536-iteration loops around a line with REPEAT 4095 would send",
        "2^44 vectors, so the run is read in its middle, where VECTOR_COUNT and",
        "RESULT_COUNT are past 2^16 and SEQ has wrapped, and then aborted. A loop of",
        "65,536 iterations then runs to its end. The 2^40 wrap itself is not",
        "reached."])
    case.tg(0, underrun=1)
    program = Program(0x2C0)
    program.put(LOOP, arg=0xFFFF)
    program.put(LOOP, arg=0xFFFF)
    program.put(code=COMPARE_ALL, repeat=4095)
    program.put(ENDLOOP)
    program.put(ENDLOOP)
    program.put(END)
    case.program(0, program)
    case.setup(0, 0x2C0)
    at = case.start(0)
    for step in range(3):
        cycle = at + 30_000 * (step + 1)
        case.read(0, VECTOR_COUNT_LO, at=cycle)
        case.read(0, VECTOR_COUNT_HI)
        case.read(0, RESULT_COUNT_LO)
        case.read(0, RESULT_COUNT_HI)
        case.read(0, STATUS)
    case.write(0, CTRL, ABORT, at=at + 100_000)
    case.set(f"tg_abort 0 {at + 100_002}")
    case.wait_idle(0, 10)
    case.readback(0)
    case.wait(0, 40)
    program = Program(0x2D0)
    program.put(LOOP, arg=0xFFFF, code=COMPARE_ALL)
    program.put(ENDLOOP)
    program.put(END)
    case.run(0, program, start=0x2D0, note="a loop of 65,536 iterations")
    return case


# ============================================================================
# Random programs
# ============================================================================
class RandomProgram:
    """Random program with legal nesting, forward jumps and subroutines placed
    after END, so it always ends."""

    def __init__(self, rng, base, lines, matches=True, compare=0.4, long_repeat=0.05):
        self.rng = rng
        self.program = Program(base)
        self.budget = lines
        self.matches = matches
        self.compare = compare
        self.long_repeat = long_repeat
        self.pending = []

    def code(self):
        rng = self.rng
        if rng.random() < self.compare:
            return codes(*[rng.choice((D0, D1, CL, CH, CM, MASK, KEEP)) for _ in range(8)])
        return codes(*[rng.choice((D0, D1, MASK, KEEP)) for _ in range(8)])

    def repeat(self):
        rng = self.rng
        if rng.random() < self.long_repeat:
            return rng.randrange(20, 300)
        return rng.choice((0, 0, 0, 1, 2, 3))

    def line(self, op=NEXT, arg=0, code=None, tset=None):
        rng = self.rng
        self.budget -= 1
        return self.program.put(op, code=self.code() if code is None else code,
                                tset=rng.randrange(4) if tset is None else tset,
                                trig=int(rng.random() < 0.2), repeat=self.repeat(), arg=arg)

    def block(self, loops, calls, in_match, depth):
        rng = self.rng
        for _ in range(rng.randrange(1, 6)):
            if self.budget <= 0:
                self.line()
                return
            choice = rng.random()
            if choice < 0.35 or depth > 6:
                self.line()
            elif choice < 0.55 and loops < 4:
                self.line(LOOP, arg=rng.choice((0, 1, 2, 3)))
                self.block(loops + 1, calls, in_match, depth + 1)
                self.line(ENDLOOP)
            elif choice < 0.7 and calls < 4:
                call = self.line(CALL)
                self.pending.append((call, loops, calls + 1, in_match, depth + 1))
            elif choice < 0.8:
                jump = self.line(JUMP)
                for _ in range(rng.randrange(0, 4)):
                    self.program.put(op=rng.choice((0xA, ENDLOOP, RETURN, ENDMATCH, END)))
                self.program.patch(jump, self.program.at)
            elif choice < 0.9 and self.matches and not in_match:
                self.line(MATCH, arg=rng.randrange(0, 6))
                self.block(loops, calls, True, depth + 1)
                self.line(ENDMATCH, code=COMPARE0 if rng.random() < 0.5 else None)
            else:
                self.line()

    def build(self):
        while self.budget > 0:
            self.block(0, 0, False, 0)
        self.line(END)
        while self.pending:
            call, loops, calls, in_match, depth = self.pending.pop(0)
            self.program.at = (self.program.at + self.rng.randrange(0, 4)) & 0xFFF
            self.program.patch(call, self.program.at)
            self.block(loops, calls, in_match, depth)
            self.line(RETURN)
        return self.program


def random_program(seed, base, lines, limit, **options):
    rng = random.Random(seed)
    while True:
        program = RandomProgram(rng, base, lines, **options).build()
        try:
            vectors, _ = bound(program, base)
        except CaseError:
            continue
        if vectors <= limit and len(program.lines) < 600:
            return program


def case_random(number, ready, period, rate, long_repeat=0.05):
    name = f"ps_random_{number}"
    case = Case(name, [
        "Random programs on a fixed seed: any line any operation with legal",
        f"nesting, forward jumps and calls to every word position, ready {ready}",
        f"percent, P = {period / T:g} T, random fails of {rate} per mille of compared",
        "pins. Both instances run their own programs in local mode."], seed=number,
        sync="loop")
    for inst in (0, 1):
        case.tg(inst, period=period, ready=ready, latency=(6, 18, 2))
        case.set(f"dev_rate {inst} {rate}")
    for run in range(3):
        for inst in (0, 1):
            base = (0x400 * (inst + 2 * run) + 17 * number) & 0xFFF
            program = random_program(1000 * number + 10 * run + inst, base, 40, 4000,
                                     long_repeat=long_repeat)
            case.run(inst, program, start=base, pad_set=(number + run) % 64,
                     config=LOCAL | (STOP_ON_FAIL if run == 2 and inst == 1 else 0),
                     note=f"random program {run}")
    return case


def case_target_rate(number):
    case = Case(f"ps_target_rate_{number}", [
        "Random programs into an always-ready port at P = T, for target-ps-rate:",
        "no cycle without a vector from the first vector to END. Match bodies",
        "compare pin 0 against random fails of the device model."], seed=100 + number,
        sync="loop")
    for inst in (0, 1):
        case.tg(inst, period=T)
        case.set(f"dev_rate {inst} 150")
    for run in range(2):
        for inst in (0, 1):
            base = (0x800 * inst + 0x200 * run + 5 * number) & 0xFFF
            program = random_program(5000 + 100 * number + 10 * run + inst, base, 60, 6000,
                                     compare=0.2, long_repeat=0.02)
            case.run(inst, program, start=base, note=f"random program {run}")
    return case


def case_target_latency():
    case = Case("ps_target_latency", sync="loop", purpose=[
        "Match loops of one to eight body lines starting at every position for",
        "target-ps-latency, in local mode on both instances, with random fails",
        "of 30 percent per compared pin. Instance 1 has latencies of 8 and 22."])
    case.tg(0)
    case.tg(1, latency=(8, 22, 0))
    for inst in (0, 1):
        case.set(f"dev_rate {inst} 300")
        for position in range(4):
            program = Program(0x100 * position + position)
            for body in (0, 1, 3, 7):
                match_block(program, 4, 1, body_lines=body)
            program.put(END)
            case.run(inst, program, start=0x100 * position + position,
                     note=f"position {position}")
    return case


def case_target_fail():
    case = Case("ps_target_fail", [
        "Every result failing at one result per clock for target-ps-fail: 69,651",
        "vectors compare all eight pins and fail. Every fail is counted, the pin",
        "counts saturate at 65,535, and all 256 capture entries are read back."])
    case.tg(0, period=T)
    case.set("dev_rate 0 1000")
    program = Program(0x600)
    program.put(LOOP, arg=16, code=COMPARE_ALL)
    program.put(code=COMPARE_ALL, repeat=4095)
    program.put(ENDLOOP, code=COMPARE_ALL)
    program.put(END, code=COMPARE_ALL)
    case.run(0, program, start=0x600, entries=256)
    return case


# ============================================================================
# Case list
# ============================================================================
CASES = [
    case_op_positions, case_one_line_bodies, case_nested_loops, case_call_return,
    case_endloop_endmatch, case_repeat_trig,
    *[lambda cause=cause: case_pattern_error(cause) for cause in range(8)],
    case_review_4, case_match_found, case_match_timeout, case_review_1,
    case_sync_latency, case_sync_ready, case_review_2, case_sync_stop, case_sync_stop_wait,
    case_stop_local,
    case_abort, case_tg_error_restart, case_review_5, case_capture_entries,
    case_idle_results, case_reset_midrun, case_apb_access, case_irq_race,
    case_start_results, case_review_6, case_review_7,
    lambda: case_random(1, 100, 2 * T, 20),
    lambda: case_random(2, 70, 2 * T, 40),
    lambda: case_random(3, 60, 3 * T, 10, long_repeat=0.1),
    lambda: case_random(4, 85, 0x18000, 30),
    *[lambda number=number: case_target_rate(number) for number in range(1, 5)],
    case_target_latency, case_target_fail,
]


def main():
    parser = argparse.ArgumentParser(description="Write the pattern sequencer case files.")
    parser.add_argument("--out", default=CASE_DIR, help="output folder")
    parser.add_argument("--only", nargs="*", help="case names to write")
    parser.add_argument("--check", action="store_true",
                        help="compare with the files on disk instead of writing")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    stale = []
    for build in CASES:
        case = build()
        if args.only and case.name not in args.only:
            continue
        path = os.path.join(args.out, case.name + ".case")
        text = case.render()
        if args.check:
            if not os.path.exists(path) or open(path).read() != text:
                stale.append(case.name)
            continue
        with open(path, "w") as handle:
            handle.write(text)
    if stale:
        print("stale case files: " + " ".join(stale))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
