#!/usr/bin/env python3
# ============================================================================
# gen_cases.py : generator of the timing generator case files
# ============================================================================

import argparse
import hashlib
import os
import sys
from fractions import Fraction

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASE_DIR = os.path.join(HERE, "cases")
TOOL = "dv/tg/tests/gen_cases.py"

# ============================================================================
# Constants
# ============================================================================
T_FS         = 2_777_778
D_FS         = 1_000_000
MARGIN_FS    = 3_000_000
LEAD         = 6
ENTRY_LAT    = 3
RETURN_LAT   = 8
RESULT_LAT   = 3
EVQ_DEPTH    = 4
ROB_DEPTH    = 32
PINS         = 8
CHANS        = 6
SETS         = 64
ONE          = 1 << 16
STEP         = 256

# APB budget per transaction, an upper bound used to place timed stimulus.
# Timing memory accesses have wait states that the interface leaves open.
APB_FIRST    = 8
REG_COST     = 2
TABLE_COST   = 6

# Registers
ID           = 0x0000
CTRL         = 0x0004
STATUS       = 0x0008
IRQ_EN       = 0x000C
IRQ_FLAGS    = 0x0010
ERR_INFO     = 0x0014
ERR_VECTOR   = 0x0018
VECTOR_COUNT = 0x001C
RESULT_COUNT = 0x0020
FAIL_COUNT   = 0x0024
FIRST_FAIL   = 0x0028
FIRST_FAIL_V = 0x002C
CAL_PERIOD   = 0x0030
CAL_SAMPLES  = 0x0034
CAL_NOM_CMP  = 0x0038
CAL_NOM_DRV  = 0x003C
CAL_CTRL     = 0x0040
CAL_STATUS   = 0x0060
PERIOD       = 0x0400
DESKEW       = 0x0800
TIMING       = 0x1000

# CTRL commands
ARM          = 0x1
START        = 0x2
ABORT        = 0x4
CAL_ARM      = 0x8

# Pin codes, formats, channels, levels
D0, D1, CL, CH, CM, MASK, KEEP, RSVD = range(8)
NRZ, RZ, RO, SBC = range(4)
E0, E1, E2, E3, C0, C1 = range(6)
LOW, HIGH, MID = 0, 1, 2
COMPARES     = (CL, CH, CM)

# Event actions
ACT_LOW, ACT_HIGH, ACT_OFF = 0, 1, 2
ACT_STROBE, ACT_OPEN, ACT_CLOSE = 0, 1, 2

# Calibration
CAL_PHASES   = 6
CAL_STEPS    = 11
CAL_GAP      = 2
CAL_HALF_WIN = 512


def period_reg(value):
    return int(round(Fraction(value) * ONE))


def steps(value):
    return int(round(Fraction(value) * STEP))


def deskew_addr(pin, chan):
    return DESKEW + 0x20 * pin + 4 * chan


def timing_addr(pin, tset, word):
    return TIMING + 0x800 * pin + 0x20 * tset + 4 * word


def vector_word(codes, tset, end=False, trig=False):
    word = 0
    for pin, code in enumerate(codes):
        word |= (code & 7) << (3 * pin)
    return word | (tset << 24) | (int(end) << 30) | (int(trig) << 31)


def seeded_rng(name):
    digest = hashlib.sha256(name.encode()).digest()
    return np.random.default_rng(int.from_bytes(digest[:8], "little"))


def step_fs(count):
    return Fraction(count * T_FS, STEP)


# ============================================================================
# Timing sets
# ============================================================================
class PinTiming:
    def __init__(self, offsets, fmt=NRZ, window=False):
        assert len(offsets) == CHANS
        self.offsets = list(offsets)
        self.fmt = fmt
        self.window = window


class TimingSet:
    def __init__(self, period, pins):
        assert len(pins) == PINS
        self.period = period
        self.pins = pins


def uniform_set(period, offsets, fmt=NRZ, window=False):
    return TimingSet(period, [PinTiming(offsets, fmt, window) for _ in range(PINS)])


class Tables:
    def __init__(self):
        self.sets = {}
        self.deskew = {}

    def deskew_of(self, pin, chan):
        return self.deskew.get((pin, chan), 0)


# Standard layout for directed cases: drive edges and driver-off early in the
# vector, compares from 2.5 T, period 8 T, so that device changes near t0 sit
# well away from every strobe.
STD_PERIOD   = period_reg(8)
STD_OFFSETS  = [steps(Fraction(1, 4)), steps(Fraction(1, 2)), steps(1), steps(Fraction(1, 2)),
                steps(Fraction(5, 2)), steps(Fraction(11, 2))]


# ============================================================================
# Event timing
# ============================================================================
class Event:
    def __init__(self, pin, chan, action, cycle, code):
        self.pin = pin
        self.chan = chan
        self.action = action
        self.cycle = cycle
        self.code = code


def fire_time(t0, offset, deskew):
    """Fire cycle and vernier code of t0 (16.16) + offset (16.8) + deskew (2.8)."""
    total = t0 + (offset << 8) + (deskew << 8)
    rounded = (total + (1 << 7)) >> 8
    return rounded >> 8, rounded & 0xFF


def pin_events(code, timing, driver_on):
    """Channel and action of every event of one pin, and the new driver state."""
    events = []
    if code in (D0, D1):
        level = ACT_HIGH if code == D1 else ACT_LOW
        other = ACT_LOW if code == D1 else ACT_HIGH
        if timing.fmt == NRZ:
            events = [(E1, level)]
        elif timing.fmt == RZ:
            events = [(E1, level), (E2, ACT_LOW)]
        elif timing.fmt == RO:
            events = [(E1, level), (E2, ACT_HIGH)]
        else:
            events = [(E0, other), (E1, level), (E2, other)]
        return events, True
    if code in COMPARES or code == MASK:
        if driver_on:
            events.append((E3, ACT_OFF))
        if code in COMPARES:
            if timing.window:
                events += [(C0, ACT_OPEN), (C1, ACT_CLOSE)]
            else:
                events.append((C0, ACT_STROBE))
        return events, False
    return events, driver_on


class Tracker:
    """Start times, events and result cycles of one run, with the legality checks."""

    def __init__(self, tables, start, driver):
        self.tables = tables
        self.start = start
        self.t0 = (start + LEAD) << 16
        self.driver = list(driver)
        self.last_fire = {}
        self.pending = {}
        self.vectors = []
        self.last_result = None

    def add(self, tset, codes, end=False, legal=True):
        tset_timing = self.tables.sets[tset]
        issue = (self.t0 >> 16) - LEAD + 1
        entry = issue + ENTRY_LAT
        driver = list(self.driver)
        events = []
        problems = []
        for pin in range(PINS):
            timing = tset_timing.pins[pin]
            pairs, driver[pin] = pin_events(codes[pin], timing, driver[pin])
            for chan, action in pairs:
                cycle, code = fire_time(self.t0, timing.offsets[chan], self.tables.deskew_of(pin, chan))
                events.append(Event(pin, chan, action, cycle, code))
            if codes[pin] in COMPARES and timing.window and timing.offsets[C1] <= timing.offsets[C0]:
                problems.append("window")
        for event in events:
            key = (event.pin, event.chan)
            still = [c for c in self.pending.get(key, []) if c >= entry + 1]
            if event.cycle <= entry:
                problems.append(("past", event.pin, event.chan))
            elif key in self.last_fire and event.cycle <= self.last_fire[key]:
                problems.append(("order", event.pin, event.chan))
            elif len(still) >= EVQ_DEPTH:
                problems.append(("full", event.pin, event.chan))
        waiting = sum(1 for v in self.vectors if v["result"] >= issue)
        if waiting >= ROB_DEPTH - 2:
            problems.append("rob")
        if legal and problems:
            return None

        for event in events:
            key = (event.pin, event.chan)
            self.last_fire[key] = event.cycle
            self.pending[key] = [c for c in self.pending.get(key, []) if c >= entry + 1] + [event.cycle]
        completes = [e.cycle + RETURN_LAT for e in events
                     if (e.chan == C0 and e.action == ACT_STROBE) or (e.chan == C1 and e.action == ACT_CLOSE)]
        complete = max(completes) if completes else issue + ENTRY_LAT
        result = complete + RESULT_LAT
        if self.last_result is not None:
            result = max(result, self.last_result + 1)
        self.last_result = result
        self.vectors.append({"t0": self.t0, "issue": issue, "events": events, "result": result,
                             "codes": list(codes), "set": tset, "end": end, "problems": problems})
        self.driver = driver
        self.t0 += tset_timing.period
        return self.vectors[-1]

    def end(self):
        """First IDLE cycle after a normal end."""
        last = self.last_result if self.last_result is not None else self.start
        fires = [e.cycle for v in self.vectors for e in v["events"]]
        return max([last] + fires) + 1


# ============================================================================
# Case
# ============================================================================
class Case:
    def __init__(self, name, purpose, seed=1, jitter=0):
        self.name = name
        self.purpose = purpose
        self.seed = seed
        self.jitter = jitter
        self.skews = {}
        self.devices = []
        self.resets = []
        self.apb = [[], []]
        self.vecs = [[], []]
        self.starts = []
        self.drops = []
        self.spurious = []
        self.busy = [APB_FIRST, APB_FIRST]
        self.tables = [Tables(), Tables()]
        self.driver = [[False] * PINS, [False] * PINS]
        self.last = 0
        self.cycles = None

    # ------------------------------------------------------------------------
    # Stimulus lines
    # ------------------------------------------------------------------------
    def touch(self, cycle):
        self.last = max(self.last, cycle)

    def _slot(self, inst, addr, at):
        cost = TABLE_COST if addr >= TIMING else REG_COST
        begin = self.busy[inst] if at is None else max(at, self.busy[inst])
        self.busy[inst] = begin + cost
        self.touch(self.busy[inst])
        return 0 if at is None else at

    def exact(self, inst, at):
        """Check that every earlier access of the instance has surely completed by cycle at."""
        if at < self.busy[inst]:
            raise ValueError(f"{self.name}: access of instance {inst} at {at} may queue behind "
                             f"earlier accesses (free by {self.busy[inst]})")

    def write(self, inst, addr, data, strb=0xF, at=None):
        cycle = self._slot(inst, addr, at)
        self.apb[inst].append(f"apb {inst} {cycle} W 0x{addr:04X} 0x{data & 0xFFFFFFFF:08X} 0x{strb:X}")

    def read(self, inst, addr, at=None):
        cycle = self._slot(inst, addr, at)
        self.apb[inst].append(f"apb {inst} {cycle} R 0x{addr:04X}")

    def vec(self, inst, word, at=0):
        self.vecs[inst].append(f"vec {inst} {at} 0x{word:08X}")

    def start(self, cycle):
        self.starts.append(cycle)
        self.touch(cycle)

    def reset(self, inst, cycle, count):
        self.resets.append((inst, cycle, count))
        self.busy[inst] = max(self.busy[inst], cycle + count + 4)
        self.touch(cycle + count)

    def skew(self, inst, pin, chan, value):
        self.skews[(inst, pin, chan)] = int(value)

    def device(self, inst, pin, time, level):
        self.devices.append((int(time), inst, pin, level))

    def drop(self, inst, pin, lane, cycle):
        self.drops.append(f"drop {inst} {pin} {lane} {cycle}")

    def spurious_return(self, inst, pin, lane, cycle, high, low, glitch):
        self.spurious.append(f"spurious {inst} {pin} {lane} {cycle} {high} {low} {glitch}")

    # ------------------------------------------------------------------------
    # Programming
    # ------------------------------------------------------------------------
    def program_set(self, inst, tset, timing):
        self.write(inst, PERIOD + 4 * tset, timing.period)
        for pin in range(PINS):
            pin_timing = timing.pins[pin]
            for word in range(CHANS):
                self.write(inst, timing_addr(pin, tset, word), pin_timing.offsets[word])
            self.write(inst, timing_addr(pin, tset, 6), pin_timing.fmt | (int(pin_timing.window) << 2))
        self.tables[inst].sets[tset] = timing

    def set_deskew(self, inst, pin, chan, value):
        self.write(inst, deskew_addr(pin, chan), value)
        self.tables[inst].deskew[(pin, chan)] = value

    def arm(self, inst, vectors, at=None, offer=0, trig=()):
        """ARM, then offer the vectors; trig lists the indices of the vectors with TRIG."""
        self.write(inst, CTRL, ARM, at=at)
        for index, (tset, codes, end) in enumerate(vectors):
            self.vec(inst, vector_word(codes, tset, end, index in trig), at=offer)

    def start_by_write(self, inst, gap=12):
        """START through CTRL once the FIFO has had time to fill."""
        for _ in range(gap):
            self.read(inst, STATUS)
        self.write(inst, CTRL, START)
        return self.busy[inst]

    def readback(self, inst, at=None):
        for addr in (STATUS, IRQ_FLAGS, ERR_INFO, ERR_VECTOR, VECTOR_COUNT, RESULT_COUNT,
                     FAIL_COUNT, FIRST_FAIL, FIRST_FAIL_V):
            self.read(inst, addr, at=at)
            at = None

    def plan(self, inst, start, vectors, legal=True):
        tracker = Tracker(self.tables[inst], start, self.driver[inst])
        for tset, codes, end in vectors:
            if tracker.add(tset, codes, end, legal) is None:
                tracker.add(tset, codes, end, legal=False)
                raise ValueError(f"{self.name}: vector {len(tracker.vectors) - 1} of instance {inst} "
                                 f"breaks a timing rule: {tracker.vectors[-1]['problems']}")
        return tracker

    def run_done(self, inst, tracker):
        """Record the driver state left by a run that ends normally."""
        self.driver[inst] = list(tracker.driver)
        self.touch(tracker.end())

    # ------------------------------------------------------------------------
    # Device waveforms
    # ------------------------------------------------------------------------
    def device_time(self, inst, event):
        return (event.cycle * T_FS + step_fs(event.code) + D_FS
                + self.skews.get((inst, event.pin, event.chan), 0))

    def place_device(self, inst, tracker, wanted):
        """Device transitions that give each compare the wanted level, far from every strobe.

        wanted maps (vector, pin) to a level, or to ("glitch", before, after) for a
        window that sees one change in its middle."""
        for pin in sorted({p for _, p in wanted}):
            samples = []
            drives = []
            for index, vector in enumerate(tracker.vectors):
                mine = [e for e in vector["events"] if e.pin == pin]
                for event in mine:
                    if event.chan <= E3:
                        drives.append((self.device_time(inst, event), event.action))
                opens = [e for e in mine if e.chan == C0]
                closes = [e for e in mine if e.chan == C1 and e.action == ACT_CLOSE]
                if not opens:
                    continue
                if (index, pin) not in wanted:
                    raise ValueError(f"{self.name}: no level for vector {index} pin {pin}")
                begin = self.device_time(inst, opens[0])
                finish = self.device_time(inst, closes[0]) if closes else begin
                samples.append((begin, finish, wanted[(index, pin)]))
            self._check_driver(pin, samples, drives)
            self._emit_device(inst, pin, samples)

    def _check_driver(self, pin, samples, drives):
        for begin, finish, _ in samples:
            before = [d for d in drives if d[0] < begin]
            if before and max(before)[1] != ACT_OFF:
                raise ValueError(f"{self.name}: pin {pin} driver on at a compare")
            for time, _ in drives:
                if begin - MARGIN_FS < time < finish + MARGIN_FS:
                    raise ValueError(f"{self.name}: pin {pin} driver edge near a compare")

    def _emit_device(self, inst, pin, samples):
        level = MID
        previous = None
        for begin, finish, want in sorted(samples, key=lambda s: s[0]):
            glitch = isinstance(want, tuple)
            before = want[1] if glitch else want
            if before != level:
                if previous is None:
                    time = begin - 2 * MARGIN_FS
                else:
                    time = (previous + begin) / 2
                    if time - previous <= MARGIN_FS:
                        raise ValueError(f"{self.name}: compares of pin {pin} too close for a change")
                self.device(inst, pin, max(time, 0), before)
                level = before
            if glitch:
                middle = (begin + finish) / 2
                if middle - begin <= MARGIN_FS:
                    raise ValueError(f"{self.name}: window of pin {pin} too short for a glitch")
                self.device(inst, pin, middle, want[2])
                level = want[2]
            previous = finish

    # ------------------------------------------------------------------------
    # Calibration
    # ------------------------------------------------------------------------
    def cal_setup(self, inst, period=12, samples=2, nom_compare=0x0400, nom_drive=0x0600, ref=False, at=None):
        self.write(inst, CAL_PERIOD, period, at=at)
        self.write(inst, CAL_SAMPLES, samples)
        self.write(inst, CAL_NOM_CMP, nom_compare)
        self.write(inst, CAL_NOM_DRV, nom_drive)
        self.write(inst, CAL_CTRL, int(ref))
        self.write(inst, CTRL, CAL_ARM)

    @staticmethod
    def cal_length(period=12, samples=2):
        count = 16 << samples
        return CAL_PHASES * CAL_STEPS * (count + CAL_GAP) * period

    def cal_readback(self, inst, at=None):
        self.read(inst, STATUS, at=at)
        self.read(inst, IRQ_FLAGS)
        self.read(inst, ERR_INFO)
        self.read(inst, ERR_VECTOR)
        for pin in range(PINS):
            self.read(inst, CAL_STATUS + 4 * pin)
        for pin in range(PINS):
            for chan in range(CHANS):
                self.read(inst, deskew_addr(pin, chan))

    # ------------------------------------------------------------------------
    # Output
    # ------------------------------------------------------------------------
    def text(self):
        cycles = self.cycles if self.cycles is not None else max(self.last, *self.busy) + 200
        lines = [f"# {self.name}.case : generated by {TOOL}, do not edit"]
        lines += [f"# {line}" for line in self.purpose]
        lines += [f"cycles {cycles}", f"seed {self.seed}", f"jitter {self.jitter}"]
        for (inst, pin, chan), value in sorted(self.skews.items()):
            if value:
                lines.append(f"skew {inst} {pin} {chan} {value}")
        for time, inst, pin, level in sorted(self.devices):
            lines.append(f"device {inst} {pin} {time} {level}")
        for inst, cycle, count in self.resets:
            lines.append(f"reset {inst} {cycle} {count}")
        for inst in (0, 1):
            lines += self.apb[inst]
        for inst in (0, 1):
            lines += self.vecs[inst]
        lines += [f"start {cycle}" for cycle in self.starts]
        lines += self.drops
        lines += self.spurious
        return "\n".join(lines) + "\n"


# ============================================================================
# Helpers shared by the cases
# ============================================================================
def all_pins(code):
    return [code] * PINS


def constant_devices(case, inst, levels):
    for pin, level in levels.items():
        case.device(inst, pin, 0, level)


def start_together(case, insts, gap=24):
    """Start cycle for start_i once every listed instance has surely armed and filled."""
    cycle = max(case.busy[i] for i in insts) + gap
    case.start(cycle)
    return cycle


def random_set(rng, period, window_share=0.4, formats=(NRZ, RZ, RO, SBC)):
    """Timing set with offsets below the period and random formats and compare modes."""
    limit = max(1, (period - 1) >> 8)
    pins = []
    for _ in range(PINS):
        offsets = [int(rng.integers(0, limit + 1)) for _ in range(CHANS)]
        window = bool(rng.random() < window_share)
        if window:
            low, high = sorted(rng.choice(limit + 1, size=2, replace=False))
            offsets[C0], offsets[C1] = int(low), int(high)
        pins.append(PinTiming(offsets, int(rng.choice(formats)), window))
    return TimingSet(period, pins)


def random_codes(rng, roles):
    """Codes per pin, drawn from each pin's role."""
    codes = []
    for role in roles:
        if role == "drive":
            codes.append(int(rng.choice([D0, D1, D0, D1, KEEP, MASK])))
        elif role == "compare":
            codes.append(int(rng.choice([CL, CH, CM, CL, CH, CM, MASK, KEEP])))
        else:
            codes.append(int(rng.choice([D0, D1, CL, CH, CM, MASK, KEEP, RSVD])))
    return codes


def greedy_vectors(case, inst, rng, count, sets, roles, start_guess=1000, end=True):
    """Random vectors that keep every channel in order and every queue legal."""
    tracker = Tracker(case.tables[inst], start_guess, case.driver[inst])
    vectors = []
    for index in range(count):
        last = end and index == count - 1
        chosen = None
        for _ in range(64):
            tset = int(rng.choice(sets))
            codes = random_codes(rng, roles)
            if tracker.add(tset, codes, last) is not None:
                chosen = (tset, codes, last)
                break
        if chosen is None:
            tset = int(rng.choice(sets))
            codes = all_pins(KEEP)
            tracker.add(tset, codes, last, legal=False)
            chosen = (tset, codes, last)
        vectors.append(chosen)
    return vectors


# ============================================================================
# Directed cases
# ============================================================================
def case_smoke_formats():
    case = Case("tg_smoke_formats", ["Every format with drive 0 and 1, driver-off on E3 after drive vectors."])
    for tset, fmt in enumerate((NRZ, RZ, RO, SBC)):
        case.program_set(0, tset, uniform_set(STD_PERIOD, STD_OFFSETS, fmt))
    mixed = TimingSet(STD_PERIOD, [PinTiming(STD_OFFSETS, pin % 4) for pin in range(PINS)])
    case.program_set(0, 4, mixed)
    even_one = [D1 if pin % 2 else D0 for pin in range(PINS)]
    even_zero = [D0 if pin % 2 else D1 for pin in range(PINS)]
    vectors = []
    for tset in range(5):
        vectors += [(tset, even_one, False), (tset, even_zero, False), (tset, all_pins(MASK), False),
                    (tset, all_pins(KEEP), False), (tset, all_pins(D1), False), (tset, all_pins(D0), False)]
    vectors += [(4, all_pins(MASK), False), (0, all_pins(D1), True)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def compare_levels(vectors, pins, phase=0):
    """A level for each compare so that every code meets every level over the run."""
    wanted = {}
    for index, (_, codes, _) in enumerate(vectors):
        for pin in pins:
            if codes[pin] in COMPARES:
                wanted[(index, pin)] = (LOW, HIGH, MID)[(2 * index + pin + phase) % 3]
    return wanted


def case_smoke_strobe():
    case = Case("tg_smoke_strobe", ["Edge strobe compares CL, CH and CM passing and failing, device levels changing "
                                    "between vectors."])
    case.program_set(0, 0, uniform_set(STD_PERIOD, STD_OFFSETS, NRZ))
    vectors = [(0, all_pins(D1), False)]
    for index in range(18):
        codes = [(CL, CH, CM)[(index + pin) % 3] for pin in range(PINS)]
        vectors.append((0, codes, False))
        if index % 6 == 5:
            vectors.append((0, all_pins(D0), False))
    vectors.append((0, all_pins(CH), True))
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {0: HIGH, 1: LOW, 2: MID})
    case.place_device(0, tracker, compare_levels(vectors, range(3, PINS)))
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_smoke_window():
    case = Case("tg_smoke_window", ["Window compares CL, CH and CM passing, failing on level and failing on a "
                                    "glitch inside the window."])
    case.program_set(0, 0, uniform_set(STD_PERIOD, STD_OFFSETS, NRZ, window=True))
    vectors = [(0, all_pins(D0), False)]
    for index in range(18):
        codes = [(CL, CH, CM)[(index + 2 * pin) % 3] for pin in range(PINS)]
        vectors.append((0, codes, False))
        if index % 7 == 6:
            vectors.append((0, all_pins(D1), False))
    vectors.append((0, all_pins(CL), True))
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {0: LOW, 1: MID})
    wanted = compare_levels(vectors, range(2, PINS), phase=1)
    for (index, pin), level in list(wanted.items()):
        if (index + pin) % 5 == 0:
            codes = vectors[index][1]
            passing = {CL: LOW, CH: HIGH, CM: MID}[codes[pin]]
            wanted[(index, pin)] = ("glitch", (passing + 1) % 3, passing)
    case.place_device(0, tracker, wanted)
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_mask_keep():
    case = Case("tg_mask_keep", ["MASK and KEEP, the reserved code, and driver-off placed only while the driver is on."])
    case.program_set(0, 0, uniform_set(STD_PERIOD, STD_OFFSETS, NRZ))
    case.program_set(0, 1, uniform_set(STD_PERIOD, STD_OFFSETS, SBC, window=True))
    half = [D1 if pin < 4 else MASK for pin in range(PINS)]
    checks = [CH if pin % 2 == 0 else CL for pin in range(PINS)]
    vectors = [(0, all_pins(D1), False), (0, all_pins(KEEP), False), (0, all_pins(RSVD), False),
               (0, all_pins(MASK), False), (0, all_pins(MASK), False), (1, all_pins(D0), False),
               (1, all_pins(KEEP), False), (0, checks, False), (0, half, False), (1, all_pins(KEEP), False),
               (0, all_pins(MASK), False), (1, half, False), (1, checks, False), (0, all_pins(RSVD), False),
               (0, [KEEP, MASK, CL, CH, CM, D0, D1, RSVD], True)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {pin: (HIGH, LOW, MID)[pin % 3] for pin in range(PINS)})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_set_switch():
    case = Case("tg_set_switch", ["Sixteen timing sets at P = T, the set changing on every vector."])
    rng = seeded_rng("tg_set_switch")
    for tset in range(16):
        case.program_set(0, tset, random_set(rng, ONE))
    roles = ["drive"] * 4 + ["compare"] * 4
    vectors = [(index % 16, random_codes(rng, roles), index == 199) for index in range(200)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {4: LOW, 5: HIGH, 6: MID, 7: HIGH})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def random_program(case, inst, rng, period_of, deskew=True):
    for tset in range(SETS):
        case.program_set(inst, tset, random_set(rng, period_of(tset)))
    if deskew:
        for pin in range(PINS):
            for chan in range(CHANS):
                case.set_deskew(inst, pin, chan, int(rng.integers(-256, 256)))


def case_random(name, unit_period, count=500):
    purpose = ["Random program over all 64 timing sets with random offsets below P and random deskews,"]
    purpose.append("every period T." if unit_period else "random periods from T to 6 T with fractions.")
    case = Case(name, purpose)
    rng = seeded_rng(name)

    def period_of(tset):
        if unit_period:
            return ONE
        return int(rng.integers(ONE, 6 * ONE))

    roles_of = [["any"] * PINS, ["drive"] * 4 + ["compare"] * 4]
    every = []
    for inst in (0, 1):
        random_program(case, inst, rng, period_of)
        vectors = greedy_vectors(case, inst, rng, count, range(SETS), roles_of[inst])
        case.arm(inst, vectors)
        every.append(vectors)
        constant_devices(case, inst, {pin: int(rng.integers(0, 3)) for pin in range(PINS)})
    start = start_together(case, [0, 1])
    for inst in (0, 1):
        tracker = case.plan(inst, start, every[inst])
        case.run_done(inst, tracker)
        case.readback(inst, at=tracker.end() + 10)
    return case


def case_period_extremes():
    case = Case("tg_period_extremes", ["P = T, the largest period on the END vector, a period with a tie of the "
                                       "vernier rounding, and periods just above T."])
    case.program_set(0, 0, uniform_set(ONE, [0, 40, 80, 120, 160, 200], SBC))
    case.program_set(0, 1, uniform_set(0xFFFF_FFFF, [steps(3), steps(1), 0, steps(2), steps(Fraction(5, 2)),
                                                     steps(4)], RZ, window=True))
    case.program_set(0, 2, uniform_set(ONE + (ONE >> 9), [0, 1, 2, 3, 100, 255], NRZ))
    case.program_set(0, 3, uniform_set(ONE + 1, [255, 0, 128, 64, 32, 16], RO))
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_period_extremes")
    vectors = []
    for index in range(40):
        vectors.append((0, random_codes(rng, roles), False))
    for index in range(600):
        vectors.append((2, random_codes(rng, roles), False))
    for index in range(200):
        vectors.append((3, random_codes(rng, roles), False))
    vectors.append((1, [D1, D0, D1, D0, CH, CL, CM, CH], True))
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: LOW})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_offset_max():
    case = Case("tg_offset_max", ["Every offset one step below the period, at P = T, 3.5 T and just above 1.5 T."])
    periods = [ONE, period_reg(Fraction(7, 2)), period_reg(Fraction(3, 2)) + 0x40]
    for tset, period in enumerate(periods):
        top = (period - 1) >> 8
        case.program_set(0, tset, TimingSet(period, [PinTiming([top] * 4 + [top - 1, top], pin % 4, pin >= 4)
                                                     for pin in range(PINS)]))
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_offset_max")
    vectors = greedy_vectors(case, 0, rng, 300, [0, 1, 2], roles)
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: LOW})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_deskew_extremes():
    case = Case("tg_deskew_extremes", ["Deskew -256 on every channel of instance 0 and +255 on every channel of "
                                       "instance 1, offsets 0 and P - 1 step at P = T."])
    low = uniform_set(ONE, [0, 0, 0, 0, 0, 255], SBC, window=False)
    high = uniform_set(ONE, [255, 255, 255, 255, 254, 255], SBC, window=False)
    for pin in range(4, PINS):
        low.pins[pin].window = True
        high.pins[pin].window = True
    roles = ["drive"] * 4 + ["compare"] * 4
    every = []
    for inst, value in ((0, -256), (1, 255)):
        case.program_set(inst, 0, low)
        case.program_set(inst, 1, high)
        for pin in range(PINS):
            for chan in range(CHANS):
                case.set_deskew(inst, pin, chan, value)
        rng = seeded_rng(f"tg_deskew_extremes_{inst}")
        vectors = greedy_vectors(case, inst, rng, 300, [0, 1], roles)
        case.arm(inst, vectors)
        every.append(vectors)
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    start = start_together(case, [0, 1])
    for inst in (0, 1):
        tracker = case.plan(inst, start, every[inst])
        case.run_done(inst, tracker)
        case.readback(inst, at=tracker.end() + 10)
        for pin in range(PINS):
            case.read(inst, deskew_addr(pin, pin % CHANS))
    return case


# ============================================================================
# Run control and register cases
# ============================================================================
def compare_program(case, inst, window=False):
    case.program_set(inst, 0, uniform_set(ONE, [20, 60, 100, 10, 120, 200], SBC, window))


def case_underrun():
    case = Case("tg_underrun", ["Underrun at P = T when the source stops, and at P = 4 T with one vector just in "
                                "time and the next one cycle late."])
    compare_program(case, 0)
    case.program_set(1, 0, uniform_set(period_reg(4), STD_OFFSETS[:4] + [steps(2), steps(3)], NRZ))
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_underrun")
    first = [(0, random_codes(rng, roles), False) for _ in range(12)]
    second = [(0, random_codes(rng, roles), False) for _ in range(6)]
    case.arm(0, first)
    case.arm(1, second)
    start = start_together(case, [0, 1])
    case.vec(0, vector_word(all_pins(KEEP), 0), at=start + 400)
    case.vec(1, vector_word(all_pins(CH), 0), at=start + 1 + 6 * 4 - 3)
    case.vec(1, vector_word(all_pins(CL), 0, True), at=start + 1 + 7 * 4 - 2)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: LOW})
    constant_devices(case, 1, {pin: HIGH for pin in range(PINS)})
    for inst in (0, 1):
        case.readback(inst, at=start + 120)
    return case


def case_abort():
    case = Case("tg_abort", ["ABORT while strobe compares are in flight, reads and a table write while draining, then "
                             "a second run."])
    compare_program(case, 0)
    roles = ["drive"] * 2 + ["compare"] * 6
    rng = seeded_rng("tg_abort")
    first = [(0, random_codes(rng, roles), index == 35) for index in range(36)]
    case.arm(0, first)
    start = start_together(case, [0])
    case.exact(0, start + 29)
    case.write(0, CTRL, ABORT, at=start + 29)
    case.read(0, STATUS)
    case.write(0, PERIOD, period_reg(2))
    case.read(0, STATUS)
    case.read(0, ERR_INFO)
    case.read(0, ERR_VECTOR)
    case.write(0, CTRL, ARM)
    case.readback(0, at=start + 60)
    case.read(0, PERIOD)
    second = [(0, random_codes(rng, roles), index == 19) for index in range(20)]
    case.arm(0, second)
    case.start_by_write(0)
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID, 5: HIGH, 6: LOW, 7: MID})
    guess = case.busy[0]
    tracker = case.plan(0, guess, second)
    case.readback(0, at=tracker.end() + 10)
    case.cycles = tracker.end() + 200
    return case


def case_table_busy():
    case = Case("tg_table_busy", ["Table writes and a timing read refused in ARMED, RUNNING and CAL_ARMED, tables "
                                  "unchanged afterwards."])
    compare_program(case, 0)
    case.set_deskew(0, 2, C0, 17)
    protected = [(PERIOD, 0x0002_0000), (PERIOD + 4 * 63, 0x0003_0000), (deskew_addr(2, C0), 5),
                 (timing_addr(0, 0, 4), 33), (timing_addr(7, 0, 6), 1)]
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_table_busy")
    vectors = [(0, random_codes(rng, roles), index == 59) for index in range(60)]
    case.program_set(0, 1, uniform_set(period_reg(4), STD_OFFSETS[:4] + [steps(1), steps(2)], RZ))
    vectors = [(1, codes, end) for _, codes, end in vectors]
    case.arm(0, vectors)
    for addr, data in protected:
        case.write(0, addr, data)
    case.read(0, timing_addr(0, 0, 4))
    start = start_together(case, [0])
    case.exact(0, start + 20)
    for addr, data in protected:
        case.write(0, addr, data, at=start + 20 if addr == PERIOD else None)
    case.read(0, timing_addr(3, 1, 5))
    case.read(0, PERIOD + 4)
    case.read(0, deskew_addr(2, C0))
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: LOW})
    case.run_done(0, tracker)
    case.cal_setup(0, at=tracker.end() + 10)
    for addr, data in protected:
        case.write(0, addr, data)
    case.read(0, STATUS)
    case.write(0, CTRL, ABORT)
    case.read(0, STATUS)
    case.read(0, IRQ_FLAGS)
    for addr, _ in protected:
        case.read(0, addr)
    return case


def case_reset_midrun():
    case = Case("tg_reset_midrun", ["Instance 0 reset in mid-run while instance 1 runs on, instance 1 reset while "
                                    "armed, each with an access in the first cycle",
                                    "after the reset, then runs on the kept timing memories."])
    for inst in (0, 1):
        compare_program(case, inst, window=bool(inst))
        case.set_deskew(inst, 1, E1, -40)
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_reset_midrun")
    first = [(0, random_codes(rng, roles), index == 29) for index in range(30)]
    other = [(0, random_codes(rng, roles), index == 59) for index in range(60)]
    case.arm(0, first)
    case.arm(1, other)
    start = start_together(case, [0, 1])
    reset_at = start + 24
    case.reset(0, reset_at, 3)
    case.read(0, STATUS, at=reset_at + 3)
    for addr in (ID, IRQ_FLAGS, ERR_INFO, PERIOD, deskew_addr(1, E1), CAL_PERIOD, timing_addr(0, 0, 4)):
        case.read(0, addr)
    case.tables[0].deskew.clear()
    case.driver[0] = [False] * PINS
    second = [(0, random_codes(rng, roles), index == 19) for index in range(20)]
    case.arm(0, second)
    case.start_by_write(0)
    tracker = case.plan(0, case.busy[0], second)
    case.readback(0, at=tracker.end() + 10)

    # Instance 1 runs through the reset of instance 0, then is reset while armed
    tracker = case.plan(1, start, other)
    case.run_done(1, tracker)
    case.readback(1, at=tracker.end() + 10)
    held = [(0, random_codes(rng, roles), False) for _ in range(20)]
    case.arm(1, held)
    armed_reset = case.busy[1] + 30
    case.reset(1, armed_reset, 5)
    case.read(1, STATUS, at=armed_reset + 5)
    case.read(1, STATUS)
    case.read(1, deskew_addr(1, E1))
    case.tables[1].deskew.clear()
    case.driver[1] = [False] * PINS
    rest = [(0, random_codes(rng, roles), index == 9) for index in range(10)]
    case.arm(1, rest)
    case.start_by_write(1)
    tracker = case.plan(1, case.busy[1], held[16:] + rest)
    case.readback(1, at=tracker.end() + 10)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: LOW})
    constant_devices(case, 1, {4: LOW, 5: HIGH, 6: MID, 7: LOW})
    return case


def case_registers():
    case = Case("tg_registers", ["Register access rules: unmapped and unaligned addresses, read-only registers, "
                                 "range checks, refused commands and byte strobes."])
    inst = 0
    case.read(inst, ID)
    case.write(inst, ID, 0)
    case.read(inst, CTRL)
    case.write(inst, STATUS, 0xFFFF_FFFF)
    for addr in (ERR_INFO, ERR_VECTOR, VECTOR_COUNT, RESULT_COUNT, FAIL_COUNT, FIRST_FAIL, FIRST_FAIL_V,
                 CAL_STATUS, CAL_STATUS + 28):
        case.write(inst, addr, 0x1234_5678)
        case.read(inst, addr)

    # Unmapped and unaligned
    for addr in (0x0044, 0x005C, 0x0080, 0x00FC, 0x0100, 0x03FC, 0x0500, 0x07FC, deskew_addr(0, 6),
                 deskew_addr(7, 7), 0x0900, 0x0FFC, timing_addr(0, 0, 7), timing_addr(7, 63, 7), 0x5000, 0xFFFC,
                 0x0001, 0x0002, 0x0403, 0x0806, 0x1001):
        case.read(inst, addr)
        case.write(inst, addr, 0x0001_0000)
    case.read(inst, PERIOD + 4)

    # Interrupt enables and reserved bits
    case.write(inst, IRQ_EN, 0xFFFF_FFFF)
    case.read(inst, IRQ_EN)
    case.write(inst, IRQ_EN, 0, strb=0x1)
    case.read(inst, IRQ_EN)
    case.write(inst, IRQ_FLAGS, 0xFF)
    case.read(inst, IRQ_FLAGS)

    # PERIOD range and strobes
    period = PERIOD + 4 * 5
    for data, strb in ((0x0000_FFFF, 0xF), (0x0001_0000, 0xF), (0xFFFF_FFFF, 0xF), (0, 0x3), (0, 0xC),
                       (0x0000_1234, 0x0), (0x0002_0000, 0x4), (0x0001_0000, 0xC), (0x0000_00AB, 0x1)):
        case.write(inst, period, data, strb)
        case.read(inst, period)

    # DESKEW range and strobes
    deskew = deskew_addr(3, C1)
    for data, strb in ((255, 0xF), (256, 0xF), (0xFFFF_FF00, 0xF), (0xFFFF_FEFF, 0xF), (0x200, 0xF),
                       (0x7F, 0x1), (0x100, 0x2), (0x0300_0000, 0x8), (0, 0x2), (0, 0x0)):
        case.write(inst, deskew, data, strb)
        case.read(inst, deskew)

    # Calibration registers and CAL_ARM preconditions
    for addr, values in ((CAL_PERIOD, (11, 12, 255, 0, 100)), (CAL_SAMPLES, (5, 4, 0, 7, 3))):
        for value in values:
            case.write(inst, addr, value)
            case.read(inst, addr)
    case.write(inst, CAL_PERIOD, 12)
    for nom_compare, nom_drive in ((0x0A01, 0x0600), (0x01FF, 0x0600), (0x0400, 0x0801), (0x0400, 0x03FF),
                                   (0x0A00, 0x0800), (0x0200, 0x0400)):
        case.write(inst, CAL_NOM_CMP, nom_compare)
        case.write(inst, CAL_NOM_DRV, nom_drive)
        case.write(inst, CTRL, CAL_ARM)
        case.read(inst, STATUS)
        case.write(inst, CTRL, ABORT)
    case.write(inst, CAL_NOM_CMP, 0xFF12_3456, strb=0x3)
    case.read(inst, CAL_NOM_CMP)
    case.write(inst, CAL_CTRL, 0xFFFF_FFFF)
    case.read(inst, CAL_CTRL)

    # Commands
    for data in (START, ABORT, ARM | START, ARM | ABORT, START | CAL_ARM, 0, 0x10, ARM):
        case.write(inst, CTRL, data)
        case.read(inst, STATUS)
    for data in (ARM, CAL_ARM, ARM | 0x10):
        case.write(inst, CTRL, data)
    case.write(inst, CTRL, ARM, strb=0x0)
    case.read(inst, STATUS)
    case.write(inst, CTRL, ABORT)
    case.read(inst, STATUS)
    case.read(inst, IRQ_FLAGS)

    # Timing memory with strobes
    word = timing_addr(5, 17, 2)
    for data, strb in ((0x00AB_CDEF, 0xF), (0x0012_3456, 0x2), (0xFF00_0000, 0xC), (0x0000_0099, 0x1),
                       (0xFFFF_FFFF, 0x0)):
        case.write(inst, word, data, strb)
        case.read(inst, word)
    config = timing_addr(6, 63, 6)
    case.write(inst, config, 0xFFFF_FFFF)
    case.read(inst, config)
    case.write(inst, config, 0)
    case.read(inst, config)
    return case


def case_registers_reserved():
    case = Case("tg_registers_reserved", ["Writes with reserved bits set above a range-checked field: CAL_PERIOD "
                                          "0x10C, CAL_SAMPLES 0x9, DESKEW 0x300 and 0x0000_0400."])
    for addr, data in ((CAL_PERIOD, 0x10C), (CAL_PERIOD, 0xFFFF_FF20), (CAL_SAMPLES, 0x9), (CAL_SAMPLES, 0xF8),
                       (deskew_addr(4, E2), 0x300), (deskew_addr(4, E2), 0x0000_0400),
                       (deskew_addr(4, E2), 0xFFFF_FC80), (CAL_NOM_CMP, 0x7F00_0500), (IRQ_EN, 0xFFFF_FF00)):
        case.write(0, addr, data)
        case.read(0, addr)
    return case


def case_irq():
    case = Case("tg_irq", ["Interrupt from DONE and from an abort, enables, write-one-to-clear and partial clears."])
    compare_program(case, 0)
    case.write(0, IRQ_EN, 0x01)
    vectors = [(0, [D1, D0, KEEP, MASK, CH, CL, CM, CH], index == 9) for index in range(10)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    case.run_done(0, tracker)
    done = tracker.end() + 10
    case.read(0, IRQ_FLAGS, at=done)
    case.write(0, IRQ_FLAGS, 0xFE)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_FLAGS, 0x01, strb=0x0)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_FLAGS, 0x01)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_EN, 0x10)
    long_run = [(0, [D0, D1, CH, CL, KEEP, KEEP, KEEP, KEEP], index == 199) for index in range(200)]
    case.arm(0, long_run)
    begin = case.start_by_write(0)
    case.write(0, CTRL, ABORT, at=begin + 30)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_EN, 0x00, at=begin + 60)
    case.read(0, IRQ_FLAGS)
    case.write(0, IRQ_EN, 0x1F)
    case.write(0, IRQ_FLAGS, 0x10)
    case.read(0, IRQ_FLAGS)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    return case


def case_start_both():
    case = Case("tg_start_both", ["START write in the cycle of start_i gives one start; ABORT in ARMED in the cycle of "
                                  "start_i wins."])
    for inst in (0, 1):
        compare_program(case, inst)
    first = [(0, [D1, D0, CH, CL, CM, MASK, KEEP, CH], index == 14) for index in range(15)]
    case.arm(0, first)
    case.arm(1, first)
    start = max(case.busy) + 24
    case.exact(0, start - 1)
    case.exact(1, start - 1)
    case.write(0, CTRL, START, at=start - 1)
    case.write(1, CTRL, ABORT, at=start - 1)
    case.start(start)
    case.read(0, STATUS)
    case.read(1, STATUS)
    tracker = case.plan(0, start, first)
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    case.readback(1, at=tracker.end() + 10)
    second = [(0, [D0, D1, CL, CH, CM, KEEP, MASK, CL], index == 7) for index in range(8)]
    case.arm(1, second)
    case.start_by_write(1)
    case.write(0, CTRL, START)
    case.read(0, STATUS)
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID, 7: HIGH})
    constant_devices(case, 1, {2: LOW, 3: HIGH, 4: MID, 7: LOW})
    tracker = case.plan(1, case.busy[1], second)
    case.readback(1, at=tracker.end() + 10)
    return case


def case_two_instances():
    case = Case("tg_two_instances", ["Two instances started together by start_i with different programs."])
    rng = seeded_rng("tg_two_instances")
    compare_program(case, 0, window=True)
    case.program_set(0, 1, random_set(rng, ONE))
    case.program_set(1, 0, random_set(rng, period_reg(Fraction(5, 2))))
    case.program_set(1, 1, random_set(rng, period_reg(Fraction(7, 3))))
    for pin in range(PINS):
        case.set_deskew(1, pin, pin % CHANS, int(rng.integers(-256, 256)))
    every = []
    roles = [["drive"] * 3 + ["compare"] * 5, ["compare"] * 4 + ["drive"] * 4]
    for inst in (0, 1):
        vectors = greedy_vectors(case, inst, rng, 120, [0, 1], roles[inst])
        case.arm(inst, vectors)
        every.append(vectors)
    constant_devices(case, 0, {3: HIGH, 4: LOW, 5: MID, 6: HIGH, 7: LOW})
    constant_devices(case, 1, {0: HIGH, 1: LOW, 2: MID, 3: LOW})
    start = start_together(case, [0, 1])
    for inst in (0, 1):
        tracker = case.plan(inst, start, every[inst])
        case.run_done(inst, tracker)
        case.readback(inst, at=tracker.end() + 10)
    return case


def case_period_wrap():
    case = Case("tg_period_wrap", ["Seventeen vectors at the largest period, so start and fire cycles wrap modulo "
                                   "2^20, then short vectors."])
    case.program_set(0, 0, uniform_set(0xFFFF_FFFF, [steps(1), steps(2), steps(3), 0, steps(4), steps(6)], SBC,
                                       window=True))
    case.program_set(0, 1, uniform_set(period_reg(Fraction(5, 4)), [0, 60, 120, 30, 150, 300], RZ))
    codes = [[(D0, D1)[(index + pin) % 2] if pin < 4 else (CL, CH, CM)[(index + pin) % 3] for pin in range(PINS)]
             for index in range(40)]
    vectors = [(0, codes[index], False) for index in range(17)]
    vectors += [(1, codes[index], index == 39) for index in range(17, 40)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    if (tracker.vectors[16]["t0"] >> 16) < (1 << 20):
        raise ValueError("tg_period_wrap: the start times do not pass 2^20")
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_underrun_first():
    case = Case("tg_underrun_first", ["Underrun of the first vector: a start with an empty FIFO, and a vector taken "
                                      "one cycle too late;", "then a run of one END vector and a first vector "
                                      "taken just in time."])
    for inst in (0, 1):
        compare_program(case, inst)
        case.write(inst, CTRL, ARM)
    start = start_together(case, [0, 1])
    case.vec(1, vector_word([D1, D0, CH, CL, CM, KEEP, MASK, CH], 0), at=start - 1)
    for inst in (0, 1):
        case.readback(inst, at=start + 40)
    case.arm(0, [(0, [D0, D1, CL, CH, CM, MASK, KEEP, CL], True)], offer=start + 20)
    case.start_by_write(0)
    case.readback(0, at=case.busy[0] + 30)

    again = max(case.busy) + 40
    case.write(1, CTRL, ARM, at=again - 30)
    case.vec(1, vector_word([D0, D1, CL, CH, CM, KEEP, MASK, CL], 0), at=again - 2)
    for index in range(10):
        case.vec(1, vector_word([D1, D0, CH, CL, CM, KEEP, MASK, CH], 0, index == 9))
    case.start(again)
    case.readback(1, at=again + 60)
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID, 7: HIGH})
    constant_devices(case, 1, {2: HIGH, 3: LOW, 4: MID, 7: HIGH})
    return case


def case_irq_race():
    case = Case("tg_irq_race", ["A write clearing IRQ_FLAGS.DONE that takes effect in the cycle DONE is set "
                                "(instance 0) and one cycle later (instance 1)."])
    vectors = [(0, [D1, D0, CH, CL, CM, KEEP, MASK, CH], index == 7) for index in range(8)]
    for inst in (0, 1):
        compare_program(case, inst)
        case.write(inst, IRQ_EN, 0x01)
        case.arm(inst, vectors)
    start = start_together(case, [0, 1])
    for inst in (0, 1):
        tracker = case.plan(inst, start, vectors)
        case.run_done(inst, tracker)
        done = tracker.end() - 1 + inst
        case.exact(inst, done - 1)
        case.write(inst, IRQ_FLAGS, 0x01, at=done - 1)
        case.read(inst, IRQ_FLAGS)
        case.write(inst, IRQ_FLAGS, 0x01)
        case.read(inst, IRQ_FLAGS)
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID, 7: HIGH})
    constant_devices(case, 1, {2: HIGH, 3: LOW, 4: MID, 7: HIGH})
    return case


def case_reset_calibration():
    case = Case("tg_reset_calibration", ["Instance 0 reset in the middle of a calibration, instance 1 ABORT in "
                                         "CAL_ARMED in the cycle of start_i,", "then instance 1 reset while DRAINING, "
                                         "each reset followed by an access in its first cycle."], seed=21,
                jitter=2000)
    random_skews(case, 0, seeded_rng("tg_reset_calibration"))
    case.cal_setup(0, 12, 0, 0x0540, 0x0680, ref=True)
    begin = case.start_by_write(0, gap=0)
    reset_at = begin + 6000
    case.reset(0, reset_at, 4)
    case.cal_readback(0, at=reset_at + 4)
    compare_program(case, 0)
    vectors = [(0, [D1, D0, CH, CL, CM, KEEP, MASK, CH], index == 11) for index in range(12)]
    case.arm(0, vectors)
    case.start_by_write(0)
    case.readback(0, at=case.busy[0] + 60)

    case.cal_setup(1, 12, 0, 0x0540, 0x0680, at=begin + 100)
    race = case.busy[1] + 4
    case.exact(1, race - 1)
    case.write(1, CTRL, ABORT, at=race - 1)
    case.start(race)
    case.read(1, STATUS)
    compare_program(case, 1, window=True)
    run = [(0, [CH, CL, CM, CH, CL, CM, D1, D0], index == 39) for index in range(40)]
    case.arm(1, run)
    start = start_together(case, [1])
    abort = start + 20
    case.exact(1, abort - 1)
    case.write(1, CTRL, ABORT, at=abort - 1)
    case.reset(1, abort + 4, 2)
    case.read(1, STATUS, at=abort + 6)
    case.readback(1)
    rest = [(0, [CL, CH, CM, CL, CH, CM, D0, D1], index == 9) for index in range(10)]
    case.arm(1, rest)
    case.start_by_write(1)
    case.readback(1, at=case.busy[1] + 60)
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID, 7: HIGH})
    constant_devices(case, 1, {pin: (LOW, HIGH, MID)[pin % 3] for pin in range(PINS)})
    return case


# ============================================================================
# Cases of the plan review findings
# ============================================================================
def case_review_1():
    case = Case("tg_review_1", ["Opposite C0 and C1 deskews (+102 and -102 steps) with a legal window from 0.30 T to "
                                "0.80 T at P = T,", "and a strobe at 0.90 T followed by a window whose closing fires "
                                "in the same cycle on the other lane."])
    window = steps(Fraction(3, 10)), steps(Fraction(4, 5))
    case.program_set(0, 0, uniform_set(ONE, [10, 20, 30, 5, window[0], window[1]], NRZ, window=True))
    case.program_set(0, 1, uniform_set(ONE, [10, 20, 30, 5, steps(Fraction(9, 10)), 250], NRZ))
    for pin in range(PINS):
        case.set_deskew(0, pin, C0, 102)
        case.set_deskew(0, pin, C1, -102)
        case.skew(0, pin, C0, -int(step_fs(102)))
        case.skew(0, pin, C1, int(step_fs(102)))
    case.program_set(0, 2, uniform_set(ONE, [10, 20, 30, 5, steps(Fraction(3, 5)), steps(Fraction(9, 10))], NRZ,
                                       window=True))
    vectors = []
    for index in range(72):
        tset = (0, 0, 0, 1, 2, 0)[index % 6]
        codes = [(CL, CH, CM)[(index + pin) % 3] if pin >= 2 else (D0, D1)[index % 2] for pin in range(PINS)]
        if index % 6 == 5:
            codes[2:] = [MASK] * (PINS - 2)
        codes[1] = MASK if index % 4 == 3 else codes[1]
        vectors.append((tset, codes, index == 71))
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {2: LOW, 3: HIGH, 4: MID, 5: LOW, 6: HIGH, 7: MID})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_review_2():
    case = Case("tg_review_2", ["P = 1.1 T with E0 deskew -0.30 T and E0 offset 0, so the second vector issues late "
                                "and its edge fires early."])
    case.program_set(0, 0, uniform_set(period_reg(Fraction(11, 10)), [0, 60, 120, 30, 150, 250], SBC))
    for pin in range(PINS):
        case.set_deskew(0, pin, E0, -steps(Fraction(3, 10)))
    vectors = [(0, [(D0, D1)[(index + pin) % 2] for pin in range(PINS)], index == 79) for index in range(80)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_review_5():
    case = Case("tg_review_5", ["ABORT with window compares in flight at P = T, ARM refused while DRAINING, then "
                                "accepted, and a run started in the drain window of the first."])
    case.program_set(0, 0, uniform_set(ONE, [10, 20, 30, 5, 60, 220], NRZ, window=True))
    first = [(0, [D1 if pin == 0 else (CL, CH, CM)[(index + pin) % 3] for pin in range(PINS)], index == 35)
             for index in range(36)]
    case.arm(0, first)
    start = start_together(case, [0])
    abort = start + 30
    case.exact(0, abort - 1)
    case.write(0, CTRL, ABORT, at=abort - 1)
    for _ in range(5):
        case.write(0, CTRL, ARM)
    case.read(0, STATUS)
    case.read(0, ERR_INFO)
    second = [(0, [MASK if pin == 0 else (CH, CM, CL)[(index + pin) % 3] for pin in range(PINS)], index == 29)
              for index in range(30)]
    for tset, codes, end in second:
        case.vec(0, vector_word(codes, tset, end))
    case.start(abort + 5)
    case.start_by_write(0, gap=8)
    constant_devices(case, 0, {pin: (LOW, HIGH, MID)[pin % 3] for pin in range(PINS)})
    tracker = case.plan(0, case.busy[0], second)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_review_6():
    case = Case("tg_review_6", ["The largest period followed by short ones; the vector after it issues 65,535 T "
                                "later."])
    case.program_set(0, 0, uniform_set(ONE, [0, 50, 100, 20, 120, 200], SBC, window=True))
    case.program_set(0, 1, uniform_set(0xFFFF_FFFF, [steps(2), steps(3), steps(4), steps(1),
                                                     steps(Fraction(9, 2)), steps(6)], NRZ))
    case.program_set(0, 2, uniform_set(period_reg(Fraction(3, 2)), [0, 100, 200, 50, 300, 380], RZ))
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_review_6")
    vectors = [(0, random_codes(rng, roles), False) for _ in range(10)]
    vectors.append((1, [D1, D0, D1, D0, CH, CL, CM, CH], False))
    vectors += [(2, random_codes(rng, roles), False) for _ in range(10)]
    vectors += [(0, random_codes(rng, roles), index == 9) for index in range(10)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    case.read(0, STATUS, at=start + 1000)
    case.read(0, VECTOR_COUNT)
    case.read(0, RESULT_COUNT)
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_review_8():
    case = Case("tg_review_8", ["The source offers vectors past the END vector; the tables change before the next "
                                "arm, and those vectors run under the new tables."])
    case.program_set(0, 0, uniform_set(ONE, [10, 20, 30, 5, 60, 220], RZ))
    case.program_set(0, 1, uniform_set(period_reg(2), [40, 80, 120, 20, 160, 300], NRZ, window=True))
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_review_8")
    first = [(index % 2, random_codes(rng, roles), index == 19) for index in range(20)]
    second = [(index % 2, random_codes(rng, roles), index == 24) for index in range(25)]
    case.arm(0, first)
    for tset, codes, end in second:
        case.vec(0, vector_word(codes, tset, end))
    start = start_together(case, [0])
    tracker = case.plan(0, start, first)
    case.run_done(0, tracker)
    case.read(0, STATUS, at=tracker.end() + 10)
    case.read(0, STATUS, at=tracker.end() + 40)
    case.program_set(0, 0, uniform_set(period_reg(3), [100, 200, 300, 50, 400, 600], SBC, window=True))
    case.program_set(0, 1, uniform_set(period_reg(Fraction(5, 4)), [0, 40, 80, 10, 120, 300], RO))
    case.read(0, STATUS)
    case.write(0, CTRL, ARM)
    case.start_by_write(0)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    tracker = case.plan(0, case.busy[0], second)
    case.readback(0, at=tracker.end() + 10)
    return case


# ============================================================================
# Timing and macro errors
# ============================================================================
def error_run(case, vectors, expect=None):
    """Run meant to end in a timing error of kind expect, or in none when expect is None."""
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = Tracker(case.tables[0], start, case.driver[0])
    for tset, codes, end in vectors:
        tracker.add(tset, codes, end, legal=False)
    found = [v["problems"] for v in tracker.vectors if v["problems"]]
    if (found[0] if found else None) != expect:
        raise ValueError(f"{case.name}: first timing problem {found[0] if found else None}, meant {expect}")
    case.readback(0, at=start + 200)
    for pin in range(PINS):
        case.read(0, timing_addr(pin, 0, 6))
    return start, tracker


def case_err_order():
    case = Case("tg_err_order", ["Order error: P = 1.5 T with E1 offsets 1.4 T then 0 on consecutive vectors."])
    case.program_set(0, 0, uniform_set(period_reg(Fraction(3, 2)), [0, steps(Fraction(7, 5)), 50, 10, 80, 200]))
    case.program_set(0, 1, uniform_set(period_reg(Fraction(3, 2)), [0, 0, 50, 10, 80, 200]))
    vectors = [(0, [D1, D0, CH, CL, CM, KEEP, KEEP, KEEP], False) for _ in range(6)]
    vectors += [(0, [KEEP, D1, KEEP, KEEP, KEEP, KEEP, KEEP, KEEP], False),
                (1, [KEEP, D0, KEEP, KEEP, KEEP, KEEP, KEEP, KEEP], False)]
    vectors += [(0, all_pins(D0), index == 9) for index in range(10)]
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID})
    error_run(case, vectors, [("order", 1, E1)])
    return case


def case_err_multi():
    case = Case("tg_err_multi", ["Two timing errors in one entry cycle: order on E1 of pin 5 and a window closing "
                                 "on its opening on pin 2; pin 2 is recorded."])
    first = uniform_set(period_reg(Fraction(3, 2)), [0, 40, 50, 10, 80, 200], NRZ, window=True)
    second = uniform_set(period_reg(Fraction(3, 2)), [0, 40, 50, 10, 80, 200], NRZ, window=True)
    first.pins[5].offsets[E1] = steps(Fraction(7, 5))
    second.pins[5].offsets[E1] = 0
    second.pins[2].offsets[C1] = second.pins[2].offsets[C0]
    case.program_set(0, 0, first)
    case.program_set(0, 1, second)
    vectors = [(0, [D1, D0, CH, CL, CM, D0, KEEP, KEEP], False) for _ in range(6)]
    vectors += [(0, [D1, D0, CH, CL, CM, D1, KEEP, KEEP], False), (1, [D1, D0, CH, CL, CM, D0, KEEP, KEEP], False)]
    vectors += [(0, all_pins(D0), index == 5) for index in range(6)]
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID})
    error_run(case, vectors, ["window", ("order", 5, E1)])
    return case


def case_err_full():
    case = Case("tg_err_full", ["Queue full: E1 offset 10 T at P = T, so a fifth event waits on one channel."])
    case.program_set(0, 0, uniform_set(ONE, [0, steps(10), 50, 10, 80, 200], NRZ))
    vectors = [(0, [KEEP, KEEP, KEEP, D1 if index % 2 else D0, KEEP, KEEP, KEEP, KEEP], index == 19)
               for index in range(20)]
    error_run(case, vectors, [("full", 3, E1)])
    return case


def case_err_window():
    case = Case("tg_err_window", ["Window closing not after its opening: equal offsets on pin 5; C1 below C0 with "
                                  "deskews that reorder them at the port on pin 6."])
    good = uniform_set(ONE, [0, 20, 40, 10, 60, 200], NRZ, window=True)
    bad = uniform_set(ONE, [0, 20, 40, 10, 60, 200], NRZ, window=True)
    bad.pins[5].offsets[C1] = bad.pins[5].offsets[C0]
    bad.pins[6].offsets[C0], bad.pins[6].offsets[C1] = 150, 100
    good.pins[6].offsets[C0], good.pins[6].offsets[C1] = 20, 120
    case.program_set(0, 0, good)
    case.program_set(0, 1, bad)
    case.set_deskew(0, 6, C0, -60)
    case.set_deskew(0, 6, C1, 60)
    vectors = [(0, [D0, D1, CH, CL, CM, CH, CL, KEEP], False) for _ in range(8)]
    vectors += [(1, [D0, D1, CH, CL, CM, MASK, CL, KEEP], False), (1, [D0, D1, CH, CL, CM, CH, CL, KEEP], False)]
    vectors += [(0, all_pins(CH), index == 9) for index in range(10)]
    constant_devices(case, 0, {pin: (LOW, HIGH, MID)[pin % 3] for pin in range(PINS)})
    error_run(case, vectors, ["window"])
    return case


def case_err_rob():
    case = Case("tg_err_rob", ["Reorder buffer full: a strobe 40 T after its vector at P = T, followed by vectors "
                               "without compares."])
    case.program_set(0, 0, uniform_set(ONE, [0, 20, 40, 10, 60, 200], NRZ))
    case.program_set(0, 1, uniform_set(ONE, [0, 20, 40, 10, steps(40), steps(41)], NRZ))
    vectors = [(1, [CH, KEEP, KEEP, KEEP, KEEP, KEEP, KEEP, KEEP], False)]
    vectors += [(0, [KEEP, D1 if index % 2 else D0, KEEP, MASK, KEEP, KEEP, KEEP, KEEP], index == 59)
                for index in range(60)]
    constant_devices(case, 0, {0: HIGH})
    error_run(case, vectors, ["rob"])
    return case


def compare_vectors(count):
    vectors = []
    for index in range(count):
        codes = [(CL, CH, CM)[(index + pin) % 3] for pin in range(PINS)]
        vectors.append((0, codes, index == count - 1))
    return vectors


def case_err_macro_missing():
    case = Case("tg_err_macro_missing", ["Macro error: a due strobe return withheld on lane 0 of pin 2."])
    case.program_set(0, 0, TimingSet(ONE, [PinTiming([0, 20, 40, 10, 60, 200], NRZ, pin >= 4) for pin in range(PINS)]))
    vectors = compare_vectors(40)
    constant_devices(case, 0, {pin: (LOW, HIGH, MID)[pin % 3] for pin in range(PINS)})
    start, tracker = error_run(case, vectors)
    strobe = [e for e in tracker.vectors[12]["events"] if e.pin == 2 and e.chan == C0][0]
    case.drop(0, 2, 0, strobe.cycle + RETURN_LAT)
    return case


def case_err_macro_window():
    case = Case("tg_err_macro_window", ["Macro error: a due window return withheld on lane 1 of pin 6."])
    case.program_set(0, 0, TimingSet(ONE, [PinTiming([0, 20, 40, 10, 60, 200], NRZ, pin >= 4) for pin in range(PINS)]))
    vectors = compare_vectors(40)
    constant_devices(case, 0, {pin: (LOW, HIGH, MID)[pin % 3] for pin in range(PINS)})
    start, tracker = error_run(case, vectors)
    close = [e for e in tracker.vectors[20]["events"] if e.pin == 6 and e.chan == C1][0]
    case.drop(0, 6, 1, close.cycle + RETURN_LAT)
    return case


def case_err_macro_spurious():
    case = Case("tg_err_macro_spurious", ["Macro error: a return on lane 1 of a pin in strobe mode; returns before "
                                          "the start are ignored."])
    case.program_set(0, 0, TimingSet(ONE, [PinTiming([0, 20, 40, 10, 60, 200], NRZ, pin >= 4) for pin in range(PINS)]))
    vectors = compare_vectors(40)
    constant_devices(case, 0, {pin: (LOW, HIGH, MID)[pin % 3] for pin in range(PINS)})
    start, tracker = error_run(case, vectors)
    case.spurious_return(0, 1, 0, start - 10, 1, 0, 0)
    case.spurious_return(0, 5, 1, start - 5, 0, 1, 1)
    case.spurious_return(0, 3, 1, start + 25, 1, 0, 0)
    return case


def case_err_after_last():
    case = Case("tg_err_after_last", ["A spurious return after the last result has left but before the last drive "
                                      "edge fires: recorded, no further result."])
    case.program_set(0, 0, uniform_set(ONE, [0, 20, 40, 10, 60, 200], NRZ))
    case.program_set(0, 1, uniform_set(period_reg(2), [0, steps(Fraction(3, 2)), 40, 10, 60, 200], NRZ))
    late = uniform_set(ONE, [0, 20, 40, 10, 60, 200], NRZ)
    late.pins[0].offsets[E1] = steps(Fraction(60))
    case.program_set(0, 2, late)
    vectors = [(0, [CH, CL, CM, CH, CL, CM, CH, CL], False) for _ in range(6)]
    vectors.append((2, [D1, KEEP, KEEP, KEEP, KEEP, KEEP, KEEP, KEEP], True))
    constant_devices(case, 0, {pin: (LOW, HIGH, MID)[pin % 3] for pin in range(PINS)})
    start, tracker = error_run(case, vectors)
    result = tracker.vectors[-1]["result"]
    drive = max(e.cycle for e in tracker.vectors[-1]["events"])
    if drive - result < 20:
        raise ValueError("tg_err_after_last: the last drive edge does not fire after the last result")
    case.spurious_return(0, 4, 0, result + 10, 0, 1, 0)
    return case


def case_err_abort_same_cycle():
    case = Case("tg_err_abort_same_cycle", ["An ABORT access phase in the cycle an underrun is detected: the underrun "
                                            "is recorded."])
    compare_program(case, 0)
    vectors = [(0, [D1, D0, CH, CL, CM, KEEP, KEEP, KEEP], False) for _ in range(5)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    underrun = start + 1 + len(vectors)
    case.exact(0, underrun - 1)
    case.write(0, CTRL, ABORT, at=underrun - 1)
    case.readback(0)
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID})
    return case


# ============================================================================
# Calibration cases
# ============================================================================
def random_skews(case, inst, rng, spread=1_500_000):
    for pin in range(PINS):
        for chan in range(CHANS):
            case.skew(inst, pin, chan, int(rng.integers(-spread, spread + 1)))


def binary_search(sees, nominal):
    low, high = nominal - CAL_HALF_WIN, nominal + CAL_HALF_WIN
    if sees(low):
        return None
    for _ in range(CAL_STEPS - 1):
        middle = (low + high) // 2
        if sees(middle):
            high = middle
        else:
            low = middle
    return None if high == nominal + CAL_HALF_WIN else high


def expected_search(case, inst, period, nom_compare, nom_drive, reference):
    """Outcome of every search without jitter, from the macro rules, to check a case's intent."""
    span = period * STEP
    status = {}
    deskew = {}

    def skew_steps(pin, chan):
        return Fraction(case.skews.get((inst, pin, chan), 0)) / step_fs(1)

    for pin in range(PINS):
        for chan in (C0, C1):
            def sees(b, pin=pin, chan=chan):
                if not reference:
                    return False
                return (b + skew_steps(pin, chan) - nom_compare) % span < span // 2
            found = binary_search(sees, nom_compare)
            if found is None:
                status[(pin, chan)] = "not found"
            elif not -256 <= found - nom_compare <= 255:
                status[(pin, chan)] = "range"
            else:
                status[(pin, chan)] = "written"
                deskew[(pin, chan)] = found - nom_compare
        for chan in (E0, E1, E2, E3):
            if status[(pin, C0)] != "written":
                status[(pin, chan)] = "not run"
                continue

            def sees(b, pin=pin, chan=chan):
                strobe = b + deskew[(pin, C0)] + skew_steps(pin, C0)
                return strobe >= nom_drive + skew_steps(pin, chan)
            found = binary_search(sees, nom_drive)
            if found is None:
                status[(pin, chan)] = "not found"
            elif not -256 <= nom_drive - found <= 255:
                status[(pin, chan)] = "range"
            else:
                status[(pin, chan)] = "written"
    return status


def calibration(case, insts, ref_inst=0, samples=2, period=12, nom_compare=0x0540, nom_drive=0x0680,
                expect=None):
    """Calibrate the listed instances together; expect lists the searches meant not to be written."""
    for inst in insts:
        case.cal_setup(inst, period, samples, nom_compare, nom_drive, ref=inst == ref_inst)
    start = start_together(case, insts, gap=8)
    length = Case.cal_length(period, samples)
    end = start + 1 + length + 1
    for inst in insts:
        case.cal_readback(inst, at=end + 10)
        case.driver[inst] = [False] * PINS
        if expect is not None:
            outcome = expected_search(case, inst, period, nom_compare, nom_drive, ref_inst is not None)
            wanted = {(pin, chan): "written" for pin in range(PINS) for chan in range(CHANS)}
            wanted.update(expect.get(inst, {}))
            if outcome != wanted:
                differ = {key: outcome[key] for key in outcome if outcome[key] != wanted[key]}
                raise ValueError(f"{case.name}: searches of instance {inst} do not end as meant: {differ}")
    case.touch(end + 10)
    return start, end


def case_cal_found():
    case = Case("tg_cal_found", ["Calibration with every channel found: skews over +-1.5 ns, 2 ps RMS jitter, 64 "
                                 "samples, CAL_PERIOD 12."], seed=11, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_cal_found"))
    case.write(0, IRQ_EN, 0xE0)
    calibration(case, [0], nom_compare=0x0540, nom_drive=0x0680, expect={})
    return case


def case_cal_not_found():
    case = Case("tg_cal_not_found", ["Calibration with references outside the search window: C1 early and late on "
                                     "pins 0 and 1, E2 late on pin 2."], seed=12, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_cal_not_found"))
    case.skew(0, 0, C1, 6_000_000)
    case.skew(0, 1, C1, -6_000_000)
    case.skew(0, 2, E2, 6_000_000)
    case.skew(0, 3, E0, -6_000_000)
    calibration(case, [0], samples=0, nom_compare=0x0600, nom_drive=0x0600,
                expect={0: {(0, C1): "not found", (1, C1): "not found", (2, E2): "not found",
                            (3, E0): "not found"}})
    return case


def case_cal_no_reference():
    case = Case("tg_cal_no_reference", ["Calibration with REF_ENABLE clear: every compare search not found, drive "
                                        "searches not run."], seed=13)
    expect = {}
    for pin in range(PINS):
        expect.update({(pin, C0): "not found", (pin, C1): "not found"})
        expect.update({(pin, chan): "not run" for chan in (E0, E1, E2, E3)})
    calibration(case, [0], ref_inst=None, samples=0, nom_compare=0x0200, nom_drive=0x0400, expect={0: expect})
    return case


def case_cal_range():
    case = Case("tg_cal_range", ["Calibration with skews past the deskew range on C1 of pin 2 and E1 of pin 4, "
                                 "found inside the search window."], seed=14, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_cal_range"))
    case.skew(0, 2, C1, -3_300_000)
    case.skew(0, 4, E1, 3_300_000)
    case.skew(0, 6, E3, -3_300_000)
    calibration(case, [0], samples=0, expect={0: {(2, C1): "range", (4, E1): "range", (6, E3): "range"}})
    return case


def case_cal_c0_fail():
    case = Case("tg_cal_c0_fail", ["Calibration where C0 of pin 3 is not found and C0 of pin 5 is out of range: "
                                   "their drive searches do not run."], seed=15, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_cal_c0_fail"))
    case.skew(0, 3, C0, 6_000_000)
    case.skew(0, 5, C0, -3_300_000)
    expect = {(3, C0): "not found", (5, C0): "range"}
    expect.update({(pin, chan): "not run" for pin in (3, 5) for chan in (E0, E1, E2, E3)})
    calibration(case, [0], samples=0, expect={0: expect})
    return case


def case_cal_jitter_edge():
    case = Case("tg_cal_jitter_edge", ["Calibration with every skew 0.3 ps beside a step boundary and 2 ps RMS "
                                       "jitter, 64 samples."], seed=16, jitter=2000)
    rng = seeded_rng("tg_cal_jitter_edge")
    for pin in range(PINS):
        for chan in range(CHANS):
            count = int(rng.integers(-130, 131))
            side = 300 if (pin + chan) % 2 else -300
            case.skew(0, pin, chan, int(round(step_fs(count))) + side)
    calibration(case, [0], expect={})
    return case


def case_cal_two_instances():
    case = Case("tg_cal_two_instances", ["Two instances calibrated together, the reference driven by instance 0 only, "
                                         "started by start_i."], seed=17, jitter=2000)
    rng = seeded_rng("tg_cal_two_instances")
    random_skews(case, 0, rng)
    random_skews(case, 1, rng)
    calibration(case, [0, 1], samples=1, nom_compare=0x0480, nom_drive=0x05C0, expect={})
    return case


def case_cal_registers_busy():
    case = Case("tg_cal_registers_busy", ["Calibration register writes refused in CAL_ARMED and CALIBRATING, a write "
                                          "without strobes accepted, the values kept."], seed=22)
    random_skews(case, 0, seeded_rng("tg_cal_registers_busy"))
    registers = [(CAL_PERIOD, 20), (CAL_SAMPLES, 1), (CAL_NOM_CMP, 0x0300), (CAL_NOM_DRV, 0x0500), (CAL_CTRL, 0)]
    case.cal_setup(0, 12, 0, 0x0540, 0x0680, ref=True)
    for addr, data in registers:
        case.write(0, addr, data)
        case.read(0, addr)
    case.write(0, CAL_PERIOD, 40, strb=0x0)
    case.read(0, STATUS)
    begin = case.start_by_write(0, gap=0)
    middle = begin + 3000
    for addr, data in registers:
        case.write(0, addr, data, at=middle)
        case.read(0, addr)
        middle = None
    case.write(0, CAL_CTRL, 0, strb=0x0)
    case.read(0, STATUS)
    end = begin + Case.cal_length(12, 0) + 2
    case.cal_readback(0, at=end + 10)
    for addr, data in registers:
        case.read(0, addr)
        case.write(0, addr, data)
        case.read(0, addr)
    return case


def case_cal_abort():
    case = Case("tg_cal_abort", ["Calibration aborted in the middle of the C1 search, then a run with the deskews "
                                 "written so far."], seed=18, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_cal_abort"))
    case.cal_setup(0, 12, 0, 0x0540, 0x0680, ref=True)
    start = start_together(case, [0], gap=8)
    step = (16 + CAL_GAP) * 12
    abort = start + 1 + CAL_STEPS * step + 5 * step + 40
    case.exact(0, abort - 1)
    case.write(0, CTRL, ABORT, at=abort - 1)
    case.read(0, STATUS)
    case.cal_readback(0, at=abort + 20)
    case.driver[0] = [False] * PINS
    compare_program(case, 0)
    vectors = [(0, [D1, D0, CH, CL, CM, KEEP, MASK, CH], index == 19) for index in range(20)]
    case.arm(0, vectors)
    case.start_by_write(0)
    constant_devices(case, 0, {2: HIGH, 3: LOW, 4: MID, 7: HIGH})
    case.touch(case.busy[0] + 200)
    return case


def case_cal_run():
    case = Case("tg_cal_run", ["A run right after calibration, using the new deskews."], seed=19, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_cal_run"))
    case.program_set(0, 0, uniform_set(period_reg(4), [steps(Fraction(1, 2))] * 4 + [steps(2), steps(3)], SBC))
    _, end = calibration(case, [0], expect={})
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_cal_run_vectors")
    vectors = [(0, random_codes(rng, roles), index == 99) for index in range(100)]
    case.arm(0, vectors)
    case.start_by_write(0)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    tracker = case.plan(0, case.busy[0], vectors)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_cal_target(index):
    name = f"tg_cal_target_{index}"
    case = Case(name, ["Calibration accuracy target: skews over +-1.5 ns, 2 ps RMS jitter, 64 samples, CAL_PERIOD 12.",
                       "After calibration every edge of the run except the C0 window openings is programmed to 0.5 T "
                       "after its vector start at P = T,",
                       "so the spread of (edge time - D) modulo T over the edge lines is the calibrated spread."],
                seed=100 + index, jitter=2000)
    random_skews(case, 0, seeded_rng(name))
    middle = steps(Fraction(1, 2))
    case.program_set(0, 0, uniform_set(ONE, [middle] * 5 + [middle + 40], SBC))
    case.program_set(0, 1, uniform_set(ONE, [middle] * 4 + [0, middle], SBC, window=True))
    _, end = calibration(case, [0], expect={})
    vectors = []
    for repeat in range(4):
        vectors += [(0, all_pins(D1), False), (0, all_pins(CH), False), (0, all_pins(D0), False),
                    (1, all_pins(CL), repeat == 3)]
    case.arm(0, vectors)
    case.start_by_write(0)
    tracker = case.plan(0, case.busy[0], vectors)
    case.readback(0, at=tracker.end() + 10)
    return case


# ============================================================================
# Rate and events targets
# ============================================================================
def case_rate():
    case = Case("tg_rate", ["Rate target: 2,400 vectors at P = T, pins 0 to 3 in SBC format and pins 4 to 7 in window "
                            "compare, source always valid."])
    rate = TimingSet(ONE, [PinTiming([10, 60, 110, 5, 40, 230], SBC if pin < 4 else NRZ, pin >= 4)
                           for pin in range(PINS)])
    case.program_set(0, 0, rate)
    other = TimingSet(ONE, [PinTiming([0, 90, 200, 0, 20, 250], SBC if pin < 4 else NRZ, pin >= 4)
                            for pin in range(PINS)])
    case.program_set(0, 1, other)
    count = 2400
    vectors = []
    for index in range(count):
        codes = [(D0, D1)[(index >> pin) & 1] for pin in range(4)]
        codes += [(CL, CH, CM)[(index + pin) % 3] for pin in range(4, PINS)]
        vectors.append((int(index % 3 == 2), codes, index == count - 1))
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_events():
    case = Case("tg_events", ["Events target: a long random program over all 64 timing sets with random periods, "
                              "offsets and deskews."])
    rng = seeded_rng("tg_events")
    random_program(case, 0, rng, lambda tset: ONE if tset < 16 else int(rng.integers(ONE, 3 * ONE)))
    vectors = greedy_vectors(case, 0, rng, 3000, range(SETS), ["any"] * PINS)
    case.arm(0, vectors)
    constant_devices(case, 0, {pin: int(rng.integers(0, 3)) for pin in range(PINS)})
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


# ============================================================================
# Main
# ============================================================================
CASES = [
    case_smoke_formats,
    case_smoke_strobe,
    case_smoke_window,
    case_mask_keep,
    case_set_switch,
    lambda: case_random("tg_random_1", False),
    lambda: case_random("tg_random_2", False),
    lambda: case_random("tg_random_pt_1", True),
    lambda: case_random("tg_random_pt_2", True),
    case_period_extremes,
    case_period_wrap,
    case_offset_max,
    case_deskew_extremes,
    case_underrun,
    case_underrun_first,
    case_abort,
    case_table_busy,
    case_reset_midrun,
    case_reset_calibration,
    case_registers,
    case_registers_reserved,
    case_irq,
    case_irq_race,
    case_start_both,
    case_two_instances,
    case_review_1,
    case_review_2,
    case_review_5,
    case_review_6,
    case_review_8,
    case_err_order,
    case_err_multi,
    case_err_full,
    case_err_window,
    case_err_rob,
    case_err_macro_missing,
    case_err_macro_window,
    case_err_macro_spurious,
    case_err_after_last,
    case_err_abort_same_cycle,
    case_cal_found,
    case_cal_not_found,
    case_cal_no_reference,
    case_cal_range,
    case_cal_c0_fail,
    case_cal_jitter_edge,
    case_cal_two_instances,
    case_cal_registers_busy,
    case_cal_abort,
    case_cal_run,
    lambda: case_cal_target(1),
    lambda: case_cal_target(2),
    lambda: case_cal_target(3),
    case_rate,
    case_events,
]



# ============================================================================
# Cases for cover points that the cases above leave open
# ============================================================================
def case_cal_drive_outcomes():
    case = Case("tg_cal_drive_outcomes", ["Calibration with every drive phase not found on one pin and out of range "
                                          "on another, 16 samples."], seed=31, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_cal_drive_outcomes"))
    case.skew(0, 0, E0, 3_300_000)
    case.skew(0, 0, E1, 6_000_000)
    case.skew(0, 1, E2, -3_300_000)
    case.skew(0, 1, E3, 6_000_000)
    case.skew(0, 2, E0, -6_000_000)
    case.skew(0, 2, E1, -3_300_000)
    case.skew(0, 3, E2, 6_000_000)
    case.skew(0, 3, E3, 3_300_000)
    expect = {(0, E0): "range", (0, E1): "not found", (1, E2): "range", (1, E3): "not found",
              (2, E0): "not found", (2, E1): "range", (3, E2): "not found", (3, E3): "range"}
    calibration(case, [0], samples=0, expect={0: expect})
    return case



def case_channel_idle_long():
    case = Case("tg_channel_idle_long", ["E0, E2 and C0 used by the first vector of a run and next by the tenth, more "
                                         "than 2^19 cycles later, at the largest period."])
    case.program_set(0, 0, uniform_set(0xFFFF_FFFF, [steps(1), steps(2), steps(3), 0, steps(4), 0], SBC))
    case.program_set(0, 1, uniform_set(0xFFFF_FFFF, [0, steps(2), 0, 0, 0, 0], NRZ))
    edges = [D1, D0, D1, D0, CH, CL, CM, CH]
    middle = [D0, D1, D0, D1, KEEP, KEEP, KEEP, KEEP]
    vectors = [(0, edges, False)] + [(1, middle, False) for _ in range(8)]
    vectors += [(0, edges, False), (1, middle, True)]
    case.arm(0, vectors)
    start = start_together(case, [0])
    tracker = case.plan(0, start, vectors)
    first = {(e.pin, e.chan): e.cycle for e in tracker.vectors[0]["events"]}
    again = {(e.pin, e.chan): e.cycle for e in tracker.vectors[9]["events"]}
    if min(again[key] - first[key] for key in again if key[1] in (E0, E2, C0)) < 1 << 19:
        raise ValueError("tg_channel_idle_long: a channel is idle for less than 2^19 cycles")
    if tracker.end() >= 1 << 20:
        raise ValueError("tg_channel_idle_long: the run passes cycle 2^20")
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case

CASES += [case_cal_drive_outcomes, case_channel_idle_long]


# ============================================================================
# Trigger output
# ============================================================================
def trig_pulses(tracker, trig):
    """Pulse cycle of each TRIG vector of a run, the integer part of its t0."""
    return {index: tracker.vectors[index]["t0"] >> 16 for index in sorted(trig)
            if index < len(tracker.vectors)}


def issue_of(tracker, index):
    return tracker.vectors[index]["issue"]


def abort_in(case, inst, cycle):
    """ABORT whose abort cycle is the given cycle, one cycle after the access phase."""
    case.exact(inst, cycle - 2)
    case.write(inst, CTRL, ABORT, at=cycle - 2)


def require(case, condition, text):
    if not condition:
        raise ValueError(f"{case.name}: {text}")


def trig_program(case, inst, window=False):
    """Set 0 at 8 T with compares from 2.5 T, set 1 at P = T."""
    case.program_set(inst, 0, uniform_set(STD_PERIOD, STD_OFFSETS, NRZ, window))
    case.program_set(inst, 1, uniform_set(ONE, [20, 60, 100, 10, 120, 200], SBC, window))


def case_trig_period_t():
    case = Case("tg_trig_period_t", ["TRIG at P = T: the first vector, a block of consecutive vectors, every other "
                                     "vector and single vectors on instance 0,",
                                     "every vector from the first to the END vector on instance 1."])
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_trig_period_t")
    trigs = [{0} | set(range(10, 30)) | set(range(40, 60, 2)) | {70, 73, 78}, set(range(80))]
    every = []
    for inst in (0, 1):
        compare_program(case, inst, window=bool(inst))
        vectors = [(0, random_codes(rng, roles), index == 79) for index in range(80)]
        case.arm(inst, vectors, trig=trigs[inst])
        every.append(vectors)
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    start = start_together(case, [0, 1])
    for inst in (0, 1):
        tracker = case.plan(inst, start, every[inst])
        pulses = trig_pulses(tracker, trigs[inst])
        require(case, pulses[0] == start + LEAD, "first pulse not at s + LEAD")
        require(case, all(pulses[index + 1] == pulses[index] + 1 for index in range(10, 29)),
                "consecutive TRIG vectors do not pulse in consecutive cycles")
        case.run_done(inst, tracker)
        case.readback(inst, at=tracker.end() + 10)
    return case


def case_trig_period_1_5t():
    case = Case("tg_trig_period_1_5t", ["TRIG on every vector at P = 1.5 T, so t0 alternates between whole and half "
                                        "cycles (instance 0);",
                                        "random TRIG over sets at 1.5 T, 1.25 T and T + 2^-16 T (instance 1)."])
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_trig_period_1_5t")
    offsets = [0, 100, 200, 30, 150, 300]
    case.program_set(0, 0, uniform_set(period_reg(Fraction(3, 2)), offsets, SBC))
    case.program_set(1, 0, uniform_set(period_reg(Fraction(3, 2)), offsets, RZ, window=True))
    case.program_set(1, 1, uniform_set(period_reg(Fraction(5, 4)), [0, 80, 160, 20, 100, 250], NRZ))
    case.program_set(1, 2, uniform_set(ONE + 1, [0, 60, 120, 10, 90, 200], SBC))
    count = 60
    first = greedy_vectors(case, 0, rng, count, [0], roles)
    second = greedy_vectors(case, 1, rng, count, [0, 1, 2], roles)
    trigs = [set(range(count)), {index for index in range(count) if rng.random() < 0.5} | {0}]
    case.arm(0, first, trig=trigs[0])
    case.arm(1, second, trig=trigs[1])
    for inst in (0, 1):
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    start = start_together(case, [0, 1])
    for inst, vectors in ((0, first), (1, second)):
        tracker = case.plan(inst, start, vectors)
        pulses = trig_pulses(tracker, trigs[inst])
        if inst == 0:
            steps_between = {pulses[index + 1] - pulses[index] for index in range(count - 1)}
            require(case, steps_between == {1, 2}, "pulses at 1.5 T are not 1 and 2 cycles apart")
        case.run_done(inst, tracker)
        case.readback(inst, at=tracker.end() + 10)
    return case


def case_trig_first_last():
    case = Case("tg_trig_first_last", ["TRIG on the first vector and on an END vector without events (instance 0);",
                                       "a run of one END vector with TRIG, then TRIG on an END vector with a late "
                                       "strobe (instance 1)."])
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_trig_first_last")
    for inst in (0, 1):
        trig_program(case, inst)
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    first = [(1, random_codes(rng, roles), False) for _ in range(23)] + [(1, all_pins(KEEP), True)]
    single = [(1, [D1, D0, D1, D0, CH, CL, CM, CH], True)]
    case.arm(0, first, trig={0, 23})
    case.arm(1, single, trig={0})
    start = start_together(case, [0, 1])
    for inst, vectors in ((0, first), (1, single)):
        tracker = case.plan(inst, start, vectors)
        pulses = trig_pulses(tracker, {0, len(vectors) - 1})
        require(case, pulses[0] == start + LEAD, "first pulse not at s + LEAD")
        case.run_done(inst, tracker)
        case.readback(inst, at=tracker.end() + 10)
    late = [(1, random_codes(rng, roles), False) for _ in range(9)] + [(0, all_pins(CH), True)]
    case.arm(1, late, trig={9})
    case.start_by_write(1)
    tracker = case.plan(1, case.busy[1], late)
    case.readback(1, at=tracker.end() + 10)
    return case


def trig_wrap_case(bridge):
    """Fifteen vectors at the largest period, one at the bridge period, then P = T and 1.25 T."""
    case = Case("tg_trig_period_max", ["TRIG on fifteen vectors at the largest period, where t0 falls just below a "
                                       "cycle boundary, then a bridge vector",
                                       "that places the pulses of twelve vectors at P = T across cycle 2^20, then "
                                       "TRIG on every other vector at 1.25 T."])
    case.program_set(0, 0, uniform_set(0xFFFF_FFFF, [steps(1), steps(2), steps(3), 0, steps(4), steps(6)], SBC,
                                       window=True))
    case.program_set(0, 1, uniform_set(period_reg(Fraction(5, 4)), [0, 60, 120, 30, 150, 300], RZ))
    case.program_set(0, 2, uniform_set(bridge, [0, 60, 120, 30, 150, 300], NRZ))
    case.program_set(0, 3, uniform_set(ONE, [20, 60, 100, 10, 120, 200], SBC))
    codes = [[(D0, D1)[(index + pin) % 2] if pin < 4 else (CL, CH, CM)[(index + pin) % 3] for pin in range(PINS)]
             for index in range(40)]
    vectors = [(0, codes[index], False) for index in range(15)] + [(2, codes[15], False)]
    vectors += [(3, codes[index], False) for index in range(16, 28)]
    vectors += [(1, codes[index], index == 39) for index in range(28, 40)]
    trig = set(range(28)) | set(range(28, 40, 2)) | {39}
    case.arm(0, vectors, trig=trig)
    start = start_together(case, [0])
    return case, vectors, trig, start


def case_trig_period_max():
    wrap = 1 << 20
    _, _, _, start = trig_wrap_case(ONE)
    bridge_t0 = ((start + LEAD) << 16) + 15 * 0xFFFF_FFFF
    case, vectors, trig, again = trig_wrap_case(((wrap - 6) << 16) + (1 << 15) - bridge_t0)
    require(case, again == start, "the start cycle depends on the bridge period")
    tracker = case.plan(0, start, vectors)
    for index in range(1, 16):
        fraction = tracker.vectors[index]["t0"] & 0xFFFF
        require(case, fraction + (1 << 7) >= 1 << 16, f"t0 of vector {index} would not round up to the next cycle")
    pulses = trig_pulses(tracker, trig)
    require(case, [pulses[index] for index in range(16, 28)] == list(range(wrap - 6, wrap + 6)),
            "the pulses at P = T do not cross cycle 2^20")
    require(case, issue_of(tracker, 26) < wrap <= pulses[22], "no pulse crosses 2^20 after its issue")
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_trig_abort_before_t0():
    case = Case("tg_trig_abort_before_t0", ["Aborts between the issue and the t0 of a TRIG vector, so its pulse is cut: "
                                            "abort cycle one cycle after the issue at 8 T (instance 0)",
                                            "and one cycle before the pulse at P = T (instance 1), then an underrun "
                                            "that cuts the pulses of the last three vectors (instance 0)."])
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_trig_abort_before_t0")
    for inst in (0, 1):
        trig_program(case, inst)
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    slow = [(0, random_codes(rng, roles), index == 11) for index in range(12)]
    fast = [(1, random_codes(rng, roles), index == 39) for index in range(40)]
    slow_trig = set(range(12))
    fast_trig = {5, 6, 7, 10, 20}
    case.arm(0, slow, trig=slow_trig)
    case.arm(1, fast, trig=fast_trig)
    start = start_together(case, [0, 1])

    tracker = case.plan(0, start, slow)
    pulses = trig_pulses(tracker, slow_trig)
    abort = issue_of(tracker, 3) + 1
    require(case, pulses[2] <= abort < pulses[3], "abort not between the issue and the pulse of vector 3")
    abort_in(case, 0, abort)
    case.readback(0, at=abort + 20)

    tracker = case.plan(1, start, fast)
    pulses = trig_pulses(tracker, fast_trig)
    abort = pulses[7] - 1
    require(case, issue_of(tracker, 10) < abort < pulses[7], "abort not between the issues and the pulses")
    require(case, pulses[6] == abort, "vector 6 does not pulse in the abort cycle")
    abort_in(case, 1, abort)
    case.readback(1, at=abort + 20)

    case.driver[0] = [False] * PINS
    tail = [(1, random_codes(rng, roles), False) for _ in range(20)]
    case.arm(0, tail, trig=set(range(14, 20)))
    case.start_by_write(0)
    case.readback(0, at=case.busy[0] + 60)
    return case


def case_trig_abort_after_pulse():
    case = Case("tg_trig_abort_after_pulse", ["Aborts with the pulse cycle at or before the abort cycle: the pulse in "
                                              "the abort cycle itself at 8 T (instance 0),",
                                              "and TRIG on every vector at P = T with the abort in mid-run (instance "
                                              "1)."])
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_trig_abort_after_pulse")
    for inst in (0, 1):
        trig_program(case, inst, window=bool(inst))
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    slow = [(0, random_codes(rng, roles), index == 11) for index in range(12)]
    fast = [(1, random_codes(rng, roles), index == 59) for index in range(60)]
    slow_trig = set(range(6))
    fast_trig = set(range(60))
    case.arm(0, slow, trig=slow_trig)
    case.arm(1, fast, trig=fast_trig)
    start = start_together(case, [0, 1])

    tracker = case.plan(0, start, slow)
    abort = trig_pulses(tracker, slow_trig)[3]
    require(case, issue_of(tracker, 4) > abort, "vector 4 issues before the abort")
    abort_in(case, 0, abort)
    case.readback(0, at=abort + 20)

    tracker = case.plan(1, start, fast)
    abort = start + 40
    pulses = trig_pulses(tracker, fast_trig)
    require(case, pulses[34] == abort and issue_of(tracker, 38) < abort, "abort not between pulses at P = T")
    abort_in(case, 1, abort)
    case.readback(1, at=abort + 20)

    # A second run of instance 0 with its last pulse one cycle before the abort
    case.driver[0] = [False] * PINS
    again = [(1, random_codes(rng, roles), index == 29) for index in range(30)]
    case.arm(0, again, trig={0, 1, 2, 8})
    start = start_together(case, [0])
    tracker = case.plan(0, start, again)
    abort = trig_pulses(tracker, {8})[8] + 1
    abort_in(case, 0, abort)
    case.readback(0, at=abort + 20)
    return case


def case_trig_reset():
    case = Case("tg_trig_reset", ["A reset between the issue and the pulse of a TRIG vector at 8 T (instance 0), and "
                                  "a reset in a pulse cycle at P = T (instance 1),",
                                  "each followed by an access in the first cycle after the reset and a run with "
                                  "TRIG."])
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_trig_reset")
    for inst in (0, 1):
        trig_program(case, inst)
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    slow = [(0, random_codes(rng, roles), index == 9) for index in range(10)]
    fast = [(1, random_codes(rng, roles), index == 39) for index in range(40)]
    case.arm(0, slow, trig=set(range(10)))
    case.arm(1, fast, trig=set(range(40)))
    start = start_together(case, [0, 1])

    resets = []
    tracker = case.plan(0, start, slow)
    pulses = trig_pulses(tracker, range(10))
    resets.append((0, pulses[3] - 2, 3))
    require(case, issue_of(tracker, 3) < pulses[3] - 2, "reset not after the issue of vector 3")
    tracker = case.plan(1, start, fast)
    resets.append((1, trig_pulses(tracker, range(40))[14], 2))
    for inst, cycle, length in resets:
        case.reset(inst, cycle, length)
        case.read(inst, STATUS, at=cycle + length)
        case.read(inst, VECTOR_COUNT)
        case.driver[inst] = [False] * PINS
        again = [(1, random_codes(rng, roles), index == 19) for index in range(20)]
        case.arm(inst, again, trig=set(range(0, 20, 3)) | {19})
        case.start_by_write(inst)
        tracker = case.plan(inst, case.busy[inst], again)
        case.readback(inst, at=tracker.end() + 10)
    return case


def case_trig_calibration():
    case = Case("tg_trig_calibration", ["No pulse in a calibration: a run with TRIG on its END vector, a calibration "
                                        "of both instances with TRIG vectors offered",
                                        "meanwhile, instance 1 aborted in its calibration and running with TRIG "
                                        "while instance 0 calibrates, then a TRIG run of instance 0."],
                seed=41, jitter=2000)
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_trig_calibration")
    for inst in (0, 1):
        random_skews(case, inst, rng)
        trig_program(case, inst)
        constant_devices(case, inst, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    before = [(1, random_codes(rng, roles), index == 15) for index in range(16)]
    case.arm(0, before, trig={0, 15})
    start = start_together(case, [0])
    tracker = case.plan(0, start, before)
    case.run_done(0, tracker)

    period, samples = 12, 0
    for inst in (0, 1):
        case.cal_setup(inst, period, samples, 0x0540, 0x0680, ref=inst == 0, at=tracker.end() + 10)
    begin = start_together(case, [0, 1], gap=8)
    end = begin + 1 + Case.cal_length(period, samples) + 1
    after = [(1, random_codes(rng, roles), index == 29) for index in range(30)]
    for index, (tset, codes, last) in enumerate(after):
        case.vec(0, vector_word(codes, tset, last, index % 2 == 0), at=begin + 100)

    abort = begin + 3000
    abort_in(case, 1, abort)
    case.cal_readback(1, at=abort + 20)
    case.driver[1] = [False] * PINS
    other = [(1, random_codes(rng, roles), index == 39) for index in range(40)]
    case.arm(1, other, trig=set(range(0, 40, 3)) | {39})
    case.start_by_write(1)
    tracker = case.plan(1, case.busy[1], other)
    require(case, tracker.end() + 100 < end, "the run of instance 1 does not end inside the calibration")
    case.readback(1, at=tracker.end() + 10)

    case.cal_readback(0, at=end + 10)
    case.driver[0] = [False] * PINS
    case.write(0, CTRL, ARM)
    case.start_by_write(0)
    tracker = case.plan(0, case.busy[0], after)
    case.readback(0, at=tracker.end() + 10)
    return case


def case_trig_random():
    case = Case("tg_trig_random", ["Random TRIG bits on random programs over all 64 timing sets with random offsets "
                                   "and deskews,", "random periods from T to 6 T (instance 0) and every period T "
                                   "(instance 1)."])
    rng = seeded_rng("tg_trig_random")
    periods = [lambda tset: int(rng.integers(ONE, 6 * ONE)), lambda tset: ONE]
    roles_of = [["any"] * PINS, ["drive"] * 4 + ["compare"] * 4]
    every = []
    for inst in (0, 1):
        random_program(case, inst, rng, periods[inst])
        vectors = greedy_vectors(case, inst, rng, 500, range(SETS), roles_of[inst])
        share = (0.3, 0.6)[inst]
        case.arm(inst, vectors, trig={index for index in range(len(vectors)) if rng.random() < share})
        every.append(vectors)
        constant_devices(case, inst, {pin: int(rng.integers(0, 3)) for pin in range(PINS)})
    start = start_together(case, [0, 1])
    for inst in (0, 1):
        tracker = case.plan(inst, start, every[inst])
        case.run_done(inst, tracker)
        case.readback(inst, at=tracker.end() + 10)
    return case


CASES += [case_trig_period_t, case_trig_period_1_5t, case_trig_first_last, case_trig_period_max,
          case_trig_abort_before_t0, case_trig_abort_after_pulse, case_trig_reset, case_trig_calibration,
          case_trig_random]


# ============================================================================
# Case for the gate-level run
# ============================================================================
def gate_sets(case, inst):
    """Sets 0 to 3 with edge strobes and sets 4 to 7 with windows, the format rotating over the pins."""
    for tset in range(8):
        pins = [PinTiming(STD_OFFSETS, (pin + tset) % 4, tset >= 4) for pin in range(PINS)]
        case.program_set(inst, tset, TimingSet(STD_PERIOD, pins))


def case_gate():
    case = Case("tg_gate", ["Gate-level run: instance 1 drives and compares in every format with edge strobes and",
                            "windows while instance 0 calibrates with 16 samples, then instance 0 runs on its new",
                            "deskews. Every third vector of instance 1 and every fifth of instance 0 has TRIG."],
                seed=41, jitter=2000)
    random_skews(case, 0, seeded_rng("tg_gate"))
    for inst in (0, 1):
        case.write(inst, IRQ_EN, 0xFF)
        gate_sets(case, inst)

    # Every format against changing device levels
    vectors = []
    for tset in range(8):
        vectors.append((tset, [(D0, D1)[(tset + pin) % 2] for pin in range(PINS)], False))
        for index in range(3):
            vectors.append((tset, [(CL, CH, CM)[(index + pin + tset) % 3] for pin in range(PINS)], False))
    vectors.append((0, all_pins(D0), True))
    case.arm(1, vectors, trig=range(0, len(vectors), 3))
    start = case.start_by_write(1)
    tracker = case.plan(1, start, vectors)
    wanted = compare_levels(vectors, range(PINS))
    for (index, pin), level in list(wanted.items()):
        codes = vectors[index][1]
        if vectors[index][0] >= 4 and (index + pin) % 5 == 0:
            passing = {CL: LOW, CH: HIGH, CM: MID}[codes[pin]]
            wanted[(index, pin)] = ("glitch", (passing + 1) % 3, passing)
    case.place_device(1, tracker, wanted)
    case.run_done(1, tracker)
    case.readback(1, at=tracker.end() + 10)

    # Short calibration, then a run on the deskews it wrote
    calibration(case, [0], samples=0, expect={})
    roles = ["drive"] * 4 + ["compare"] * 4
    rng = seeded_rng("tg_gate_vectors")
    vectors = [(index % 8, random_codes(rng, roles), index == 47) for index in range(48)]
    case.arm(0, vectors, trig=range(1, len(vectors), 5))
    start = case.start_by_write(0)
    constant_devices(case, 0, {4: HIGH, 5: LOW, 6: MID, 7: HIGH})
    tracker = case.plan(0, start, vectors)
    case.run_done(0, tracker)
    case.readback(0, at=tracker.end() + 10)
    return case


CASES += [case_gate]


def main():
    parser = argparse.ArgumentParser(description="Write the timing generator case files.")
    parser.add_argument("--out", default=CASE_DIR, help="output folder")
    parser.add_argument("--only", nargs="*", help="case names to write")
    parser.add_argument("--check", action="store_true", help="compare with the files on disk instead of writing")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    stale = []
    for build in CASES:
        case = build()
        if args.only and case.name not in args.only:
            continue
        path = os.path.join(args.out, f"{case.name}.case")
        text = case.text()
        if args.check:
            if not os.path.exists(path) or open(path).read() != text:
                stale.append(case.name)
            continue
        with open(path, "w") as handle:
            handle.write(text)
        print(f"{case.name}: {text.count(chr(10))} lines")
    if stale:
        print("FAIL: case files differ from the generator: " + " ".join(stale))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
