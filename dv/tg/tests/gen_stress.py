#!/usr/bin/env python3
# ============================================================================
# gen_stress.py : random stress cases of the timing generator
# ============================================================================

import argparse
import os
import subprocess
import sys
from collections import Counter

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, HERE)

from gen_cases import (  # noqa: E402
    ABORT, ARM, C0, C1, CAL_ARM, CAL_CTRL, CAL_GAP, CAL_NOM_CMP, CAL_NOM_DRV, CAL_PERIOD,
    CAL_PHASES, CAL_SAMPLES, CAL_STATUS, CAL_STEPS, CASE_DIR, CHANS, CTRL, ERR_INFO,
    ERR_VECTOR, FAIL_COUNT, FIRST_FAIL, FIRST_FAIL_V, ID, IRQ_EN, IRQ_FLAGS, LEAD, ONE, PERIOD,
    PINS, RESULT_COUNT, RETURN_LAT, SETS, START, STATUS, STEP, T_FS, TIMING, VECTOR_COUNT,
    Case, PinTiming, TimingSet, Tracker, deskew_addr, fire_time, random_codes, seeded_rng,
    step_fs, timing_addr, vector_word,
)

TOOL = "dv/tg/tests/gen_stress.py"

# ============================================================================
# Constants
# ============================================================================
REGRESSION_SEEDS = range(1, 11)

SPAN_MIN     = 30_000
SPAN_MAX     = 60_000
CAL_MAX      = 2
CAL_LONGEST  = 30_000
FIFO_DEPTH   = 16
ENTRY_LAT    = 3
DRAIN        = 9
SLACK        = 24
REG_COST     = 2
TABLE_COST   = 8
WORD_MASK    = 0xFFFF_FFFF
OFFSET_MASK  = 0xFF_FFFF
KEEP, RSVD, MASK = 6, 7, 5

PLAIN_REGS   = (ID, CTRL, STATUS, IRQ_EN, IRQ_FLAGS, ERR_INFO, ERR_VECTOR, VECTOR_COUNT,
                RESULT_COUNT, FAIL_COUNT, FIRST_FAIL, FIRST_FAIL_V, CAL_PERIOD, CAL_SAMPLES,
                CAL_NOM_CMP, CAL_NOM_DRV, CAL_CTRL)
READ_ONLY    = (ID, STATUS, ERR_INFO, ERR_VECTOR, VECTOR_COUNT, RESULT_COUNT, FAIL_COUNT,
                FIRST_FAIL, FIRST_FAIL_V) + tuple(CAL_STATUS + 4 * pin for pin in range(PINS))
CAL_REGS     = (CAL_PERIOD, CAL_SAMPLES, CAL_NOM_CMP, CAL_NOM_DRV, CAL_CTRL)
UNMAPPED     = (0x0044, 0x0048, 0x005C, 0x0080, 0x00FC, 0x0100, 0x03FC, 0x0500, 0x07FC,
                0x0818, 0x081C, 0x08F8, 0x0900, 0x0FFC, 0x101C, 0x4FFC, 0x5000, 0x8000, 0xFFFC)

# Period classes of the timing sets, and their weight when a vector picks a set
PERIOD_CLASSES = ("unit", "near", "small", "large", "huge")
CLASS_SHARE    = (0.30, 0.20, 0.35, 0.10, 0.05)
CLASS_WEIGHT   = {"unit": 4.0, "near": 3.0, "small": 3.0, "large": 0.3, "huge": 0.0}

# CTRL values refused in every state or without a command. START alone is
# only written while IDLE, where it is refused.
QUIET_COMMANDS = (0, ARM | START, ARM | ABORT, START | CAL_ARM, ABORT | CAL_ARM, 0x10, 0xF0)


# ============================================================================
# Register views
# ============================================================================
def merge(old, data, strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask | data & mask) & WORD_MASK


def deskew_after(old, data, strb):
    """Deskew after a write, or None when the merged value is out of range."""
    value = merge(old & 0x3FF, data, strb)
    if (value >> 8 & 3) not in (0, 3):
        return None
    value &= 0x3FF
    return value - 0x400 if value & 0x200 else value


def copy_set(timing):
    return TimingSet(timing.period, [PinTiming(list(pin.offsets), pin.fmt, pin.window)
                                     for pin in timing.pins])


# ============================================================================
# Stress case
# ============================================================================
class Stress(Case):
    """Both instances walk through random episodes until each has covered its span.

    Start cycles, aborts and resets are placed exactly. The generator's own copy
    of the timing rules only steers the stimulus, and the reference model
    decides every outcome.
    """

    def __init__(self, seed):
        name = f"tg_stress_{seed}"
        super().__init__(name, [])
        self.rng = seeded_rng(name)
        self.seed = seed
        self.jitter = int(self.choice([0, 0, 1000, 2000, 3000]))
        self.count = Counter()
        self.span = self.between(SPAN_MIN, SPAN_MAX)
        self.cal_left = CAL_MAX
        self.windows = [[], []]
        self.pulses = set()
        self.used = [{}, {}]
        self.deskew_exact = [True, True]
        self.was_reset = [False, False]
        self.saved_periods = [{}, {}]
        self.fault_keys = set()

    # ------------------------------------------------------------------------
    # Random draws
    # ------------------------------------------------------------------------
    def chance(self, share):
        return bool(self.rng.random() < share)

    def between(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def choice(self, items, weights=None):
        items = list(items)
        if weights is None:
            return items[int(self.rng.integers(len(items)))]
        total = float(sum(weights))
        return items[int(self.rng.choice(len(items), p=[w / total for w in weights]))]

    def word(self):
        return int(self.rng.integers(0, 1 << 32))

    # ------------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------------
    def put(self, inst, addr, data=None, strb=0xF, at=None):
        """Untimed or timed access, a read when data is None."""
        if data is None:
            self.read(inst, addr, at=at)
        else:
            self.write(inst, addr, data, strb, at=at)

    def emit_timed(self, inst, items, fixed, quiet=None):
        """Timed accesses in cycle order.

        fixed accesses (setup cycle, addr, data, strb) must be set up in their
        cycle. Any other access that could delay one of them is left out, and so
        is one that would be set up in the quiet interval of a reset, or a
        timing memory access that could still be waiting when the reset comes.
        """
        plan = [(cycle, 0, addr, data, strb) for cycle, addr, data, strb in fixed]
        plan += [(cycle, 1, addr, data, strb) for cycle, addr, data, strb in items]
        plan.sort(key=lambda item: (item[0], item[1]))
        fixed_cycles = sorted(item[0] for item in fixed)
        for cycle, optional, addr, data, strb in plan:
            if not optional:
                if self.busy[inst] > cycle:
                    raise ValueError(f"{self.name}: access of instance {inst} at {cycle} "
                                     f"queues behind others (free by {self.busy[inst]})")
                self.put(inst, addr, data, strb, at=cycle)
                continue
            cost = TABLE_COST if addr >= TIMING else REG_COST
            begin = max(cycle, self.busy[inst])
            later = [mark for mark in fixed_cycles if mark >= cycle]
            if later and begin + cost > later[0]:
                continue
            if quiet is not None:
                reset, first = quiet
                if reset <= begin < first:
                    continue
                if addr >= TIMING and begin + cost + 2 > reset and begin < first:
                    continue
            self.put(inst, addr, data, strb, at=cycle)

    # ------------------------------------------------------------------------
    # Timing sets
    # ------------------------------------------------------------------------
    def random_period(self, kind):
        if kind == "unit":
            return ONE
        if kind == "near":
            return ONE + self.between(1, ONE // 2)
        if kind == "small":
            return self.between(ONE, 8 * ONE)
        if kind == "large":
            return self.between(8 * ONE, 120 * ONE)
        return self.between(0x0100_0000, WORD_MASK)

    def random_offset(self, reach):
        if self.chance(0.1):
            return self.choice([0, reach])
        return self.between(0, reach)

    def random_pin(self, period, reach, beyond):
        offsets = [self.random_offset(reach) for _ in range(CHANS)]
        window = self.chance(0.35) and reach > 0
        if window:
            low, high = sorted(self.between(0, reach) for _ in range(2))
            if low == high:
                low, high = (low - 1, low) if low > 0 else (0, 1)
            offsets[C0], offsets[C1] = low, high
            if self.chance(0.03):
                offsets[C0], offsets[C1] = high, self.choice([low, high])
        if beyond:
            limit = (period - 1) >> 8
            offsets[self.between(0, CHANS - 1)] = min(OFFSET_MASK, limit + self.between(1, 4 * STEP))
        return PinTiming(offsets, self.between(0, 3), window)

    def reach_of(self, period, kind):
        limit = (period - 1) >> 8
        if kind in ("unit", "near", "small") or (kind == "large" and self.chance(0.3)):
            return limit
        return min(limit, 12 * STEP)

    def random_set(self, kind):
        period = self.random_period(kind)
        reach = self.reach_of(period, kind)
        beyond = set()
        if kind != "huge" and self.chance(0.25):
            beyond = {self.between(0, PINS - 1) for _ in range(self.between(1, 2))}
        return TimingSet(period, [self.random_pin(period, reach, pin in beyond)
                                  for pin in range(PINS)])

    def write_set(self, inst, tset, timing):
        """Every word of a set, some of them in two halves by byte strobes."""
        self.put(inst, PERIOD + 4 * tset, timing.period)
        for pin in range(PINS):
            words = list(timing.pins[pin].offsets)
            words.append(timing.pins[pin].fmt | int(timing.pins[pin].window) << 2
                         | self.choice([0, 0, 0, 0xFFFF_FFF8]))
            for word, value in enumerate(words):
                addr = timing_addr(pin, tset, word)
                if word < CHANS and self.chance(0.12):
                    self.put(inst, addr, value | 0xFF00_0000, 0x3)
                    self.put(inst, addr, value, 0xC)
                else:
                    self.put(inst, addr, value)
        self.tables[inst].sets[tset] = copy_set(timing)

    def new_set(self, inst, kind=None):
        tset = self.choice([tset for tset in range(SETS) if tset not in self.used[inst]])
        if kind is None:
            kind = self.choice(PERIOD_CLASSES, CLASS_SHARE)
        self.used[inst][tset] = kind
        self.write_set(inst, tset, self.random_set(kind))
        self.count["sets"] += 1

    def random_deskew(self):
        roll = self.rng.random()
        if roll < 0.12:
            return -256
        if roll < 0.24:
            return 255
        return self.between(-256, 255)

    def write_deskews(self, inst, share=1.0):
        for pin in range(PINS):
            for chan in range(CHANS):
                if self.chance(share):
                    value = self.random_deskew()
                    self.put(inst, deskew_addr(pin, chan), value & WORD_MASK)
                    self.tables[inst].deskew[(pin, chan)] = value
        self.deskew_exact[inst] = True

    # ------------------------------------------------------------------------
    # Start placement
    # ------------------------------------------------------------------------
    def pulse_clear(self, cycle):
        """A start_i pulse here meets no instance that waits for another start."""
        return not any(first < cycle < last for both in self.windows for first, last in both)

    def window_clear(self, first, last):
        return not any(first < pulse < last for pulse in self.pulses)

    def place_start(self, inst, gap):
        """Arm cycle, start cycle and start mode of one run or calibration."""
        mode = self.choice(["ctrl", "pin", "both"], [0.4, 0.35, 0.25])
        first = self.busy[inst] + 1
        if mode != "ctrl":
            joinable = sorted(p for p in self.pulses if first + 3 <= p <= first + gap + 1500)
            if joinable and self.chance(0.6):
                pulse = joinable[0]
                arm = max(first, pulse - gap)
                if self.window_clear(arm, pulse):
                    self.count["starts joined"] += 1
                    return arm, pulse, mode
        arm = first
        for _ in range(4000):
            start = arm + gap
            clear = self.window_clear(arm, start)
            if mode != "ctrl":
                clear = clear and self.pulse_clear(start)
            if clear:
                return arm, start, mode
            arm += self.between(1, 20)
        raise ValueError(f"{self.name}: no start cycle found for instance {inst}")

    def claim_start(self, inst, arm, start, mode):
        self.windows[inst].append((arm, start))
        if mode != "ctrl" and start not in self.pulses:
            self.pulses.add(start)
            self.start(start)
        self.count[f"starts by {mode}"] += 1

    def stray_pulses(self, first, last):
        for _ in range(self.between(0, 2)):
            if last - first < 4:
                return
            cycle = self.between(first, last)
            if cycle not in self.pulses and self.pulse_clear(cycle):
                self.pulses.add(cycle)
                self.start(cycle)
                self.count["stray start_i"] += 1

    # ------------------------------------------------------------------------
    # Register traffic
    # ------------------------------------------------------------------------
    def random_read(self, inst):
        roll = self.rng.random()
        if roll < 0.55:
            return self.choice(PLAIN_REGS)
        if roll < 0.65:
            return CAL_STATUS + 4 * self.between(0, PINS - 1)
        if roll < 0.75:
            return PERIOD + 4 * self.between(0, SETS - 1)
        if roll < 0.87:
            return deskew_addr(self.between(0, PINS - 1), self.between(0, CHANS - 1))
        if roll < 0.93:
            sets = list(self.used[inst]) if self.chance(0.7) else list(range(SETS))
            return timing_addr(self.between(0, PINS - 1), self.choice(sets), self.between(0, 6))
        if roll < 0.97:
            return self.choice(UNMAPPED)
        return self.choice(PLAIN_REGS) + self.between(1, 3)

    def random_strobe(self):
        return self.choice([0xF, 0xF, 0xF, 0x0, 0x1, 0x2, 0x3, 0x4, 0x8, 0xC, 0x5, 0xE])

    def quiet_write(self, inst):
        """A write that changes no table the generator relies on, in any state."""
        roll = self.rng.random()
        strb = self.random_strobe()
        if roll < 0.15:
            return self.choice(READ_ONLY), self.word(), strb
        if roll < 0.30:
            return IRQ_FLAGS, self.word(), strb
        if roll < 0.40:
            return IRQ_EN, self.word(), strb
        if roll < 0.50:
            return CTRL, self.choice(QUIET_COMMANDS), self.choice([0xF, 0xF, 0x1, 0x0])
        if roll < 0.58:
            return self.choice(UNMAPPED + (0x0006, 0x0403, 0x1001)), self.word(), strb
        if roll < 0.64:
            return PERIOD + 4 * self.between(0, SETS - 1), self.between(0, ONE - 1), 0xF
        if roll < 0.72:
            value = self.choice([256, 511, -257, -512, 0x200, 0x1FF00])
            addr = deskew_addr(self.between(0, PINS - 1), self.between(0, CHANS - 1))
            return addr, value & WORD_MASK, 0xF
        tset = self.choice(list(self.used[inst]))
        timing = self.tables[inst].sets[tset]
        if roll < 0.82:
            pin, word = self.between(0, PINS - 1), self.between(0, 6)
            pin_timing = timing.pins[pin]
            value = pin_timing.offsets[word] if word < CHANS else \
                pin_timing.fmt | int(pin_timing.window) << 2
            return timing_addr(pin, tset, word), value, strb
        if roll < 0.90:
            return PERIOD + 4 * tset, timing.period, strb
        return self.choice(CAL_REGS), self.word(), strb

    def timed_traffic(self, inst, first, last, count):
        items = []
        for _ in range(count):
            cycle = self.between(first, max(first, last))
            if self.chance(0.6):
                items.append((cycle, self.random_read(inst), None, 0xF))
            else:
                items.append((cycle,) + self.quiet_write(inst))
        return items

    def readback_items(self, cycle):
        regs = (STATUS, IRQ_FLAGS, ERR_INFO, ERR_VECTOR, VECTOR_COUNT, RESULT_COUNT,
                FAIL_COUNT, FIRST_FAIL, FIRST_FAIL_V)
        return [(cycle + REG_COST * index, addr, None, 0xF) for index, addr in enumerate(regs)]

    def reset_access(self, inst, reset, length):
        """Setup cycle and access right after a reset: a read, or a write to IRQ_EN."""
        first = reset + length + self.between(-1, 2)
        if self.chance(0.7):
            return first, (first, self.random_read(inst), None, 0xF)
        return first, (first, IRQ_EN, self.between(0, 0xFF), 0xF)

    # ------------------------------------------------------------------------
    # Faults
    # ------------------------------------------------------------------------
    def drop_at(self, inst, pin, lane, cycle):
        if (inst, pin, lane, cycle) in self.fault_keys:
            return
        self.fault_keys.add((inst, pin, lane, cycle))
        self.drop(inst, pin, lane, cycle)
        self.touch(cycle)
        self.count["dropped returns"] += 1

    def spurious_at(self, inst, pin, lane, cycle):
        if (inst, pin, lane, cycle) in self.fault_keys:
            return
        self.fault_keys.add((inst, pin, lane, cycle))
        self.spurious_return(inst, pin, lane, cycle, self.between(0, 1), self.between(0, 1),
                             self.between(0, 1))
        self.touch(cycle)
        self.count["spurious returns"] += 1

    def run_faults(self, inst, tracker, first, last):
        due = []
        for vector in tracker.vectors:
            for event in vector["events"]:
                if event.chan == C0 and event.action == 0:
                    due.append((event.pin, 0, event.cycle + RETURN_LAT))
                elif event.chan == C1 and event.action == 2:
                    due.append((event.pin, 1, event.cycle + RETURN_LAT))
        roll = self.rng.random()
        if roll < 0.35 and due:
            self.drop_at(inst, *self.choice(due))
        elif roll < 0.6 and due:
            self.spurious_at(inst, *self.choice(due))
            self.count["returns replaced"] += 1
        else:
            self.spurious_at(inst, self.between(0, PINS - 1), self.between(0, 1),
                             self.between(first, max(first, last)))

    # ------------------------------------------------------------------------
    # Vectors
    # ------------------------------------------------------------------------
    @staticmethod
    def taken_by(arm, offers, issues, ends, cycle):
        """Vectors that the source hands over by cycle after an arm in cycle arm."""
        take = arm
        count = 0
        for index, offer in enumerate(offers):
            take = max(take + 1, offer)
            if index >= FIFO_DEPTH:
                take = max(take, issues[index - FIFO_DEPTH] + 1)
            if take > cycle:
                break
            count += 1
            if ends[index]:
                break
        return count

    def draw_set(self, inst, last):
        sets = list(self.used[inst])
        weights = [2.0 if self.used[inst][tset] == "huge" and last
                   else CLASS_WEIGHT[self.used[inst][tset]] for tset in sets]
        return self.choice(sets, weights)

    def build_vectors(self, inst, start, count, style, roles, end):
        """Vectors of one run planned from its start, kept legal unless the style is wild."""
        tracker = Tracker(self.tables[inst], start, self.driver[inst])
        vectors = []
        wild_at = self.between(0, count - 1)
        for index in range(count):
            last = end and index == count - 1
            legal = style == "clean" or (style == "one wild" and index != wild_at)
            chosen = None
            for _ in range(48 if legal else 1):
                tset = self.draw_set(inst, last)
                codes = random_codes(self.rng, roles)
                if tracker.add(tset, codes, last, legal=legal) is not None:
                    chosen = (tset, codes)
                    break
            if chosen is None:
                tset = self.draw_set(inst, last)
                codes = [self.choice([KEEP, RSVD, MASK])] * PINS
                tracker.add(tset, codes, last, legal=False)
                chosen = (tset, codes)
            vectors.append((chosen[0], chosen[1], last, int(self.chance(0.2))))
        return tracker, vectors

    @staticmethod
    def run_finish(tracker, issues, offers, ends):
        """First IDLE cycle expected, and the cycle of the first expected error."""
        finish = tracker.end()
        for vector in tracker.vectors:
            if vector["problems"]:
                fault = vector["issue"] + ENTRY_LAT
                return min(finish, fault + DRAIN + 1), fault
        for index, offer in enumerate(offers):
            if offer > issues[index] - 3:
                return min(finish, issues[index] + DRAIN + 1), issues[index]
        if not any(ends):
            underrun = (tracker.t0 >> 16) - LEAD + 1
            return max(finish, underrun + DRAIN + 1), underrun
        return finish, None

    def flush(self, inst, first, count):
        """ARM and ABORT pairs that take whatever the run left with the source.

        A run that ends early leaves the rest of its vectors, END included, with
        the source, and the next arm would take them. Every pair takes up to a
        FIFO of them and flushes it, so the next run starts on its own vectors.
        """
        cycle = max(first, self.busy[inst])
        for _ in range(count // FIFO_DEPTH + 2):
            hold = FIFO_DEPTH + self.between(1, 6)
            while not self.window_clear(cycle, cycle + hold + 2):
                cycle += self.between(5, 30)
            self.put(inst, CTRL, ARM, at=cycle)
            self.put(inst, CTRL, ABORT, at=cycle + hold)
            self.windows[inst].append((cycle + 1, cycle + hold + 1))
            cycle = self.busy[inst] + self.between(0, 3)
        self.count["flush pairs"] += count // FIFO_DEPTH + 2
        return cycle

    # ------------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------------
    def prepare_run(self, inst):
        """Table writes while IDLE: periods after a reset, new sets, new deskews."""
        if self.was_reset[inst]:
            self.was_reset[inst] = False
            if self.chance(0.85):
                for tset, period in self.saved_periods[inst].items():
                    self.put(inst, PERIOD + 4 * tset, period)
                    self.tables[inst].sets[tset].period = period
            else:
                self.count["runs on reset periods"] += 1
            if self.chance(0.5):
                self.write_deskews(inst, 0.5)
        if self.chance(0.12) and len(self.used[inst]) < 12:
            self.new_set(inst)
        if self.chance(0.12):
            tset = self.choice(list(self.used[inst]))
            self.write_set(inst, tset, self.random_set(self.used[inst][tset]))
            self.count["sets rewritten"] += 1
        if self.chance(0.15):
            self.write_deskews(inst, 0.3)
        if self.chance(0.2):
            self.put(inst, IRQ_EN, self.between(0, 0xFF))

    def run_episode(self, inst):
        self.prepare_run(inst)
        gap = self.choice([self.between(2, 6), self.between(6, 24), self.between(24, 60)])
        arm, start, mode = self.place_start(inst, gap)
        count = self.choice([self.between(4, 30), self.between(30, 150), self.between(150, 400)])
        style = self.choice(["clean", "one wild", "wild"], [0.6, 0.25, 0.15])
        roles = self.choice([["any"] * PINS, ["drive"] * 4 + ["compare"] * 4,
                             [self.choice(["drive", "compare", "any"]) for _ in range(PINS)]])
        end = self.chance(0.88)
        tracker, vectors = self.build_vectors(inst, start, count, style, roles, end)
        self.count[f"{style} runs"] += 1
        issues = [vector["issue"] for vector in tracker.vectors]

        # Source: from the arm on, with stalls or one vector about its deadline
        offers = [arm] + [0] * (len(vectors) - 1)
        stall = self.choice(["none", "gaps", "late"], [0.5, 0.35, 0.15])
        if stall == "gaps":
            for index in range(1, len(vectors)):
                if self.chance(0.12):
                    offers[index] = issues[index] - self.between(3, 14)
            self.count["source stalls"] += 1
        elif stall == "late" and len(vectors) > 1:
            index = self.between(1, len(vectors) - 1)
            offers[index] = issues[index] - 3 + self.between(0, 5)
            self.count["vectors about their deadline"] += 1
        finish, fault = self.run_finish(tracker, issues, offers, [v[2] for v in vectors])

        # Abort, reset or neither
        disrupt = self.choice(["none", "abort armed", "abort start", "abort run", "abort drain",
                               "reset"],
                              [0.55, 0.05, 0.05 if mode != "ctrl" else 0.0, 0.17, 0.08, 0.1])
        fixed = [(arm - 1, CTRL, ARM, 0xF)]
        if mode in ("ctrl", "both"):
            fixed.append((start - 1, CTRL, START, 0xF))
        abort = reset = None
        if disrupt == "abort armed" and start - arm >= 6:
            abort = self.between(arm + 2, start - 3)
        elif disrupt == "abort start":
            abort = start
            fixed = [item for item in fixed if item[2] != START]
        elif disrupt == "abort run" and finish > start + 4:
            abort = self.between(start + 1, finish - 2)
        elif disrupt == "abort drain":
            abort = self.between(min(issues[-1], finish), finish + 4)
        elif disrupt == "reset" and finish > start + 8:
            reset = self.between(start + 1, finish)
        if abort is not None:
            if mode != "pin" and start <= abort < start + REG_COST and disrupt != "abort start":
                abort = start + REG_COST
            fixed.append((abort - 1, CTRL, ABORT, 0xF))
            if self.chance(0.15) and abort > start:
                fixed.append((abort + 1, CTRL, ABORT, 0xF))
            self.count[disrupt] += 1

        # A run cut by an abort gets only the vectors the source can hand over by then
        if abort is not None and abort == min(c for c in (abort, reset, fault) if c is not None):
            ends = [vector[2] for vector in vectors]
            used = max(1, self.taken_by(arm, offers, issues, ends, abort))
            vectors, offers = vectors[:used], offers[:used]
        if end and self.chance(0.12):
            extra = [(self.draw_set(inst, False), random_codes(self.rng, roles), False, 0)
                     for _ in range(self.between(1, 12))]
            extra[-1] = (extra[-1][0], extra[-1][1], self.chance(0.7), 0)
            vectors += extra
            offers += [0] * len(extra)
            self.count["vectors after END"] += len(extra)
        for index, (tset, codes, last, spare) in enumerate(vectors):
            self.vec(inst, vector_word(codes, tset, last) | spare << 31, at=max(0, offers[index]))

        # End of the episode
        length = self.between(1, 6)
        if abort is not None:
            done = min(finish, abort + DRAIN + 2) if abort > start else abort + 2
        elif reset is not None:
            done = reset + length + 4
        else:
            done = finish

        # Register traffic, the access after a reset, faults and stray starts
        items = self.timed_traffic(inst, arm + 1, done + 20, self.between(4, 30))
        readback = done + self.between(0, 20)
        items += self.readback_items(readback)
        quiet = None
        if reset is not None:
            first, access = self.reset_access(inst, reset, length)
            fixed.append(access)
            quiet = (reset, first)
            self.resets.append((inst, reset, length))
            self.count["resets in a run"] += 1
        self.emit_timed(inst, items, fixed, quiet)
        if self.chance(0.3):
            self.run_faults(inst, tracker, start, done)
        self.stray_pulses(start + 1, done)
        self.claim_start(inst, arm, start, mode)
        if reset is not None:
            self.after_reset(inst)
        elif fault is None and abort is None and end:
            self.driver[inst] = list(tracker.driver)
        else:
            self.driver[inst] = [False] * PINS
        settled = max(readback + 2 * REG_COST * 9, max(offers) + 1)
        settled = self.flush(inst, settled, len(vectors))
        self.touch(settled)
        self.busy[inst] = max(self.busy[inst], settled + self.between(1, SLACK))

    def after_reset(self, inst):
        if not self.was_reset[inst]:
            self.saved_periods[inst] = {tset: self.tables[inst].sets[tset].period
                                        for tset in self.used[inst]}
        for tset in self.used[inst]:
            self.tables[inst].sets[tset].period = ONE
        self.tables[inst].deskew.clear()
        self.deskew_exact[inst] = True
        self.driver[inst] = [False] * PINS
        self.was_reset[inst] = True

    # ------------------------------------------------------------------------
    # Calibrations
    # ------------------------------------------------------------------------
    def cal_config(self):
        for _ in range(100):
            period = self.choice([12, 12, 12, 13, 14, 16, 20, 24])
            samples = self.choice([0, 0, 0, 0, 1, 1, 2])
            if Case.cal_length(period, samples) <= CAL_LONGEST:
                break
        span = period * STEP
        nom_compare = self.between(2 * STEP, span - 2 * STEP)
        nom_drive = self.between(4 * STEP, span - 4 * STEP)
        legal = True
        if self.chance(0.05):
            nom_compare = self.choice([2 * STEP - 1, span - 2 * STEP + 1])
            legal = False
        return period, samples, nom_compare, nom_drive, legal

    def cal_episode(self, inst):
        self.cal_left -= 1
        period, samples, nom_compare, nom_drive, legal = self.cal_config()
        ref = self.chance(0.85)
        for addr, value in ((CAL_PERIOD, period), (CAL_SAMPLES, samples),
                            (CAL_NOM_CMP, nom_compare), (CAL_NOM_DRV, nom_drive),
                            (CAL_CTRL, int(ref) | self.choice([0, 0, 0xFFFF_FFFE]))):
            self.put(inst, addr, value)
        arm, start, mode = self.place_start(inst, self.between(2, 40))
        count = 16 << samples
        step = count + CAL_GAP
        finish = start + 1 + Case.cal_length(period, samples) + 1
        self.count["calibrations"] += 1
        if not legal:
            self.count["CAL_ARM refused"] += 1
            finish = start + 2

        def issue(vector):
            return start + 1 + vector * period

        def decision(index):
            return issue((index + 1) * step - 1) + period - 4

        disrupt = self.choice(["none", "abort armed", "abort start", "abort mid", "abort decision",
                               "abort end", "reset"],
                              [0.45, 0.05, 0.05 if mode != "ctrl" else 0.0, 0.15, 0.1, 0.05, 0.15])
        if not legal:
            disrupt = "none"
        fixed = [(arm - 1, CTRL, CAL_ARM, 0xF)]
        if mode in ("ctrl", "both"):
            fixed.append((start - 1, CTRL, START, 0xF))
        abort = reset = None
        if disrupt == "abort armed" and start - arm >= 6:
            abort = self.between(arm + 2, start - 3)
        elif disrupt == "abort start":
            abort = start
            fixed = [item for item in fixed if item[2] != START]
        elif disrupt == "abort mid":
            abort = self.between(start + 2, finish - 2)
        elif disrupt == "abort decision":
            abort = decision(self.between(0, CAL_PHASES * CAL_STEPS - 1)) + self.between(-1, 1)
        elif disrupt == "abort end":
            abort = finish + self.between(-3, 1)
        elif disrupt == "reset":
            reset = self.between(start + 1, finish)
        if abort is not None:
            if mode != "pin" and start <= abort < start + REG_COST and disrupt != "abort start":
                abort = start + REG_COST
            fixed.append((abort - 1, CTRL, ABORT, 0xF))
            self.count[f"calibration {disrupt}"] += 1

        length = self.between(1, 6)
        if abort is not None:
            done = min(finish, abort + DRAIN + 2) if abort > start else abort + 2
        elif reset is not None:
            done = reset + length + 4
        else:
            done = finish

        # Reads of the search state, refused writes and the readback
        items = self.timed_traffic(inst, arm + 1, done, self.between(6, 30))
        for _ in range(self.between(2, 8)):
            cycle = self.between(start, max(start, done))
            if self.chance(0.5):
                items.append((cycle, CAL_STATUS + 4 * self.between(0, PINS - 1), None, 0xF))
            else:
                items.append((cycle, self.choice(CAL_REGS), self.between(12, 40), 0xF))
        after = done + self.between(0, 20)
        items += [(after + REG_COST * index, addr, None, 0xF) for index, addr in
                  enumerate((STATUS, IRQ_FLAGS, ERR_INFO, ERR_VECTOR, VECTOR_COUNT))]
        items += [(after + 12 + REG_COST * pin, CAL_STATUS + 4 * pin, None, 0xF)
                  for pin in range(PINS)]
        items += [(after + 30 + REG_COST * (CHANS * pin + chan), deskew_addr(pin, chan), None, 0xF)
                  for pin in range(PINS) for chan in range(CHANS) if self.chance(0.5)]
        quiet = None
        if reset is not None:
            first, access = self.reset_access(inst, reset, length)
            fixed.append(access)
            quiet = (reset, first)
            self.resets.append((inst, reset, length))
            self.count["resets in a calibration"] += 1
        self.emit_timed(inst, items, fixed, quiet)

        # Faults in the first step of a compare phase, whose strobe time is known
        if legal and self.chance(0.35):
            phase = self.between(0, 1)
            cycle = issue(phase * CAL_STEPS * step + self.between(0, count - 1))
            fire, _ = fire_time((cycle + LEAD - 1) << 16, nom_compare - 512, 0)
            pin = self.between(0, PINS - 1)
            if self.chance(0.5):
                self.drop_at(inst, pin, phase, fire + RETURN_LAT)
            else:
                self.spurious_at(inst, pin, phase, fire + RETURN_LAT)
                self.count["returns replaced"] += 1
        if legal and self.chance(0.15):
            self.spurious_at(inst, self.between(0, PINS - 1), self.between(0, 1),
                             self.between(start + 1, max(start + 1, done - 2)))

        self.stray_pulses(start + 1, done)
        self.claim_start(inst, arm, start, mode)
        if reset is not None:
            self.after_reset(inst)
        elif legal and ref:
            self.estimate_deskews(inst)
        self.driver[inst] = [False] * PINS
        self.touch(done)
        self.busy[inst] = max(self.busy[inst], done + self.between(1, SLACK))

    def estimate_deskews(self, inst):
        """Deskews that a calibration should find, to steer the timing rules of later runs."""
        for pin in range(PINS):
            for chan in range(CHANS):
                skew = self.skews.get((inst, pin, chan), 0) / float(step_fs(1))
                value = -int(round(skew))
                if -256 <= value <= 255 and abs(skew) < 500:
                    self.tables[inst].deskew[(pin, chan)] = value
        self.deskew_exact[inst] = False

    # ------------------------------------------------------------------------
    # Register bursts while IDLE
    # ------------------------------------------------------------------------
    def traffic_episode(self, inst):
        self.count["register bursts"] += 1
        for _ in range(self.between(10, 60)):
            roll = self.rng.random()
            if roll < 0.45:
                self.put(inst, self.random_read(inst))
            elif roll < 0.72:
                self.put(inst, *self.quiet_write(inst))
            elif roll < 0.75:
                self.put(inst, CTRL, START, self.choice([0xF, 0x1]))
            elif roll < 0.85:
                self.table_write(inst)
            elif roll < 0.92 and self.deskew_exact[inst]:
                pin, chan = self.between(0, PINS - 1), self.between(0, CHANS - 1)
                old = self.tables[inst].deskew_of(pin, chan)
                data = self.choice([self.random_deskew() & WORD_MASK, self.word()])
                strb = self.random_strobe()
                self.put(inst, deskew_addr(pin, chan), data, strb)
                value = deskew_after(old & WORD_MASK, data, strb)
                if value is not None:
                    self.tables[inst].deskew[(pin, chan)] = value
            else:
                data = self.choice([self.between(0, 300), self.word()])
                self.put(inst, self.choice(CAL_REGS), data, self.random_strobe())
        if self.chance(0.3):
            for addr in PLAIN_REGS + tuple(CAL_STATUS + 4 * pin for pin in range(PINS)):
                self.put(inst, addr)
            self.count["register sweeps"] += 1

    def table_write(self, inst):
        if self.chance(0.5):
            tset = self.choice([tset for tset in range(SETS) if tset not in self.used[inst]])
            if self.chance(0.5):
                self.put(inst, PERIOD + 4 * tset, self.word(), self.random_strobe())
            else:
                addr = timing_addr(self.between(0, PINS - 1), tset, self.between(0, 6))
                self.put(inst, addr, self.word(), self.random_strobe())
            return
        tset = self.choice(list(self.used[inst]))
        kind = self.used[inst][tset]
        timing = self.tables[inst].sets[tset]
        if self.chance(0.3):
            timing.period = self.random_period(kind)
            self.put(inst, PERIOD + 4 * tset, timing.period)
            return
        pin, word = self.between(0, PINS - 1), self.between(0, 6)
        fresh = self.random_pin(timing.period, self.reach_of(timing.period, kind), False)
        if word in (C0, C1) and timing.pins[pin].window:
            return
        if word < CHANS:
            value = fresh.offsets[word]
            timing.pins[pin].offsets[word] = value
        else:
            timing.pins[pin].fmt = fresh.fmt
            value = fresh.fmt | int(timing.pins[pin].window) << 2
        self.put(inst, timing_addr(pin, tset, word), value)

    # ------------------------------------------------------------------------
    # Whole case
    # ------------------------------------------------------------------------
    def setup(self):
        for inst in (0, 1):
            for pin in range(PINS):
                for chan in range(CHANS):
                    spread = 1_500_000 if self.chance(0.95) else 6_000_000
                    self.skew(inst, pin, chan, self.between(-spread, spread))
            self.put(inst, IRQ_EN, self.between(0, 0xFF))
            self.new_set(inst, "unit")
            for _ in range(self.between(2, 6)):
                self.new_set(inst)
            if self.chance(0.5):
                self.new_set(inst, "huge")
            self.write_deskews(inst, self.choice([1.0, 0.5, 0.0]))

    def episode(self, inst):
        roll = self.rng.random()
        if self.cal_left and roll < 0.14:
            self.cal_episode(inst)
            if self.chance(0.8):
                self.run_episode(inst)
        elif roll < 0.8:
            self.run_episode(inst)
        else:
            self.traffic_episode(inst)

    def build(self):
        self.setup()
        while min(self.busy) < self.span:
            self.episode(0 if self.busy[0] <= self.busy[1] else 1)
        for inst in (0, 1):
            for addr in PLAIN_REGS:
                self.put(inst, addr)
        self.cycles = max(self.last, *self.busy) + 200
        self.random_devices()
        self.purpose = self.summary()
        return self

    def random_devices(self):
        for inst in (0, 1):
            for pin in range(PINS):
                time = 0
                while time < self.cycles * T_FS:
                    self.device(inst, pin, time, self.between(0, 2))
                    time += self.between(200, 5000) * 1_000_000

    def summary(self):
        lines = [f"Random stress, seed {self.seed}, both instances, jitter {self.jitter} fs, "
                 f"{self.cycles} cycles. Stimulus planned:"]
        items = sorted(self.count.items())
        for first in range(0, len(items), 4):
            lines.append(", ".join(f"{key} {value}" for key, value in items[first:first + 4]))
        return lines

    def text(self):
        self.starts.sort()
        body = super().text().split("\n", 1)[1]
        return f"# {self.name}.case : generated by {TOOL}, do not edit\n" + body


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description="Write random stress cases of the timing generator.")
    parser.add_argument("--seed", type=int, help="first seed (default: the regression seeds)")
    parser.add_argument("--count", type=int, default=1, help="number of seeds from --seed")
    parser.add_argument("--out", help="output folder (default: the case folder for the regression "
                                      "seeds, build/tg/stress for --seed)")
    parser.add_argument("--check", action="store_true",
                        help="compare with the files on disk instead of writing")
    parser.add_argument("--run", action="store_true", help="run the cases through run_cases.py")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="parallel simulations with --run")
    parser.add_argument("--build", default="build/tg", help="build folder with --run")
    args = parser.parse_args()

    if args.seed is None:
        seeds = list(REGRESSION_SEEDS)
        out = args.out or CASE_DIR
    else:
        seeds = list(range(args.seed, args.seed + args.count))
        out = args.out or os.path.join(ROOT, "build", "tg", "stress")
    os.makedirs(out, exist_ok=True)

    paths = []
    stale = []
    for seed in seeds:
        case = Stress(seed).build()
        path = os.path.join(out, f"{case.name}.case")
        text = case.text()
        paths.append(os.path.abspath(path))
        if args.check:
            if not os.path.exists(path) or open(path).read() != text:
                stale.append(case.name)
            continue
        with open(path, "w") as handle:
            handle.write(text)
        print(f"{case.name}: {case.cycles} cycles, {text.count(chr(10))} lines")
    if stale:
        print("FAIL: case files differ from the generator: " + " ".join(stale))
        return 1
    if args.run:
        command = [sys.executable, os.path.join(ROOT, "dv", "tg", "run_cases.py"),
                   "-j", str(args.jobs), "--build", args.build] + paths
        return subprocess.run(command, cwd=ROOT).returncode
    return 0


if __name__ == "__main__":
    sys.exit(main())
