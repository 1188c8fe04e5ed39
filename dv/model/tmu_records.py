# ============================================================================
# tmu_records.py : result values, statistics and record packing
# ============================================================================

from dataclasses import dataclass, field
from fractions import Fraction

MASK64 = (1 << 64) - 1
FRAC_W = 16
INTERVAL_W = 42
VALUE_W = 48
HIST_BINS = 64

# ----------------------------------------------------------------------------
# Codes and flags
# ----------------------------------------------------------------------------
REC_MEAS = 1
REC_HIST = 2
REC_SUM = 3
REC_CAL = 4
RECORD_NAMES = {REC_MEAS: "meas", REC_HIST: "hist", REC_SUM: "summary", REC_CAL: "cal"}

ERR_NONE = 0
ERR_MISSING_TRIGGER = 1
ERR_MISSING_EDGE = 2
ERR_RANGE = 3
ERR_GUARD = 4
ERR_CODE = 5
ERR_COARSE = 6
ERR_QUEUE_FULL = 7
ERR_BAD_DESC = 8
ERR_BAD_ADDR = 9
ERR_MISSED_TRIGGER = 10
ERR_ABORTED = 11

FLAG_RANGE = 1
FLAG_COARSE = 2
FLAG_GUARD = 4
FLAG_CODE = 8
FLAG_NAMES = ((FLAG_CODE, "code"), (FLAG_GUARD, "guard"), (FLAG_COARSE, "coarse"), (FLAG_RANGE, "range"))
EXCLUDING_FLAGS = FLAG_RANGE | FLAG_COARSE


def flags_code(flags):
    """Record code of a measurement: range, then coarse and code."""
    for flag, code in ((FLAG_RANGE, ERR_RANGE), (FLAG_COARSE, ERR_COARSE), (FLAG_CODE, ERR_CODE)):
        if flags & flag:
            return code
    return ERR_NONE


# ----------------------------------------------------------------------------
# Arithmetic
# ----------------------------------------------------------------------------
def round_away(value):
    """Nearest integer of a Fraction, ties away from zero."""
    value = Fraction(value)
    magnitude = abs(value)
    result = (magnitude.numerator * 2 + magnitude.denominator) // (2 * magnitude.denominator)
    return result if value >= 0 else -result


def wrap_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < 1 << (width - 1)


def linear_center(count, tap_nominal):
    return ((2 * count + 1) * tap_nominal + (1 << 8)) >> 9


def linear_table(tap_nominal):
    return [linear_center(k, tap_nominal) for k in range(256)]


def cal_table(hits, hits_log2):
    """Bin centers of one line from its histogram, by the cumulative pass."""
    shift = hits_log2 - 15
    bias = 1 << (hits_log2 - 16)
    highest = max((k for k in range(256) if hits[k]), default=0)
    centers = []
    below = 0
    for k in range(256):
        centers.append((2 * below + int(hits[k]) + bias) >> shift)
        below += int(hits[k])
    for k in range(highest + 1, 256):
        centers[k] = (1 << 16) + centers[0]
    return centers


def interval_fs(interval, period_fs):
    return round_away(Fraction(interval * period_fs, 1 << FRAC_W))


def duty_value(high_fs, period_fs):
    return round_away(Fraction((1 << 16) * high_fs, period_fs))


def frequency_value(period_fs):
    return round_away(Fraction(10**15 * (1 << 16), period_fs))


# ----------------------------------------------------------------------------
# Statistics
# ----------------------------------------------------------------------------
@dataclass
class Stats:
    valid: int = 0
    excluded: int = 0
    coded: int = 0
    done: int = 0
    retries: int = 0
    minimum: int = 0
    maximum: int = 0
    first: int = 0
    sum_dev: int = 0
    sum_sq: int = 0
    flags: int = 0
    bins: list = field(default_factory=lambda: [0] * HIST_BINS)

    def add(self, value, flags, hist_shift):
        self.done += 1
        self.flags |= flags
        if flags & FLAG_CODE:
            self.coded += 1
        if flags & EXCLUDING_FLAGS:
            self.excluded += 1
            return
        if self.valid == 0:
            self.first = value
            self.minimum = value
            self.maximum = value
        self.valid += 1
        self.minimum = min(self.minimum, value)
        self.maximum = max(self.maximum, value)
        deviation = value - self.first
        self.sum_dev += deviation
        self.sum_sq += deviation * deviation
        index = min(max((deviation >> hist_shift) + HIST_BINS // 2, 0), HIST_BINS - 1)
        self.bins[index] = min(self.bins[index] + 1, 0xFFFF)

    def summary_payload(self):
        counts = ((self.valid & 0xFFFF) | (self.excluded & 0xFFFF) << 16
                  | (self.coded & 0xFFFF) << 32 | min(self.retries, 0xFFFF) << 48)
        if self.valid == 0:
            return [counts] + [0] * 7
        return [counts,
                self.minimum & MASK64,
                self.maximum & MASK64,
                self.first & MASK64,
                self.sum_dev & MASK64,
                (self.sum_dev >> 64) & MASK64,
                self.sum_sq & MASK64,
                (self.sum_sq >> 64) & MASK64]

    def hist_payload(self):
        beats = []
        for beat in range(HIST_BINS // 4):
            word = 0
            for lane in range(4):
                word |= (self.bins[4 * beat + lane] & 0xFFFF) << (16 * lane)
            beats.append(word)
        return beats


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------
def header(rtype, mode, tag, rep, beats, code=0, edge=0, flags=0):
    return ((rtype & 0xF) << 60 | (mode & 0xF) << 56 | (tag & 0xFF) << 48 | (rep & 0xFFFF) << 32
            | (beats & 0x1FF) << 23 | (code & 0xF) << 19 | (edge & 0x3) << 17 | (flags & 0xF) << 13)


def decode_header(word):
    return {
        "type": word >> 60 & 0xF,
        "mode": word >> 56 & 0xF,
        "tag": word >> 48 & 0xFF,
        "rep": word >> 32 & 0xFFFF,
        "beats": word >> 23 & 0x1FF,
        "code": word >> 19 & 0xF,
        "edge": word >> 17 & 0x3,
        "flags": word >> 13 & 0xF,
        "low": word & 0x1FFF,
    }


def flag_text(flags):
    names = [name for flag, name in FLAG_NAMES if flags & flag]
    return "+".join(names) if names else "-"


def header_text(word):
    fields = decode_header(word)
    name = RECORD_NAMES.get(fields["type"], f"type{fields['type']}")
    text = (f"{name} mode={fields['mode']} tag={fields['tag']} rep={fields['rep']} beats={fields['beats']}"
            f" code={fields['code']} edge={fields['edge']} flags={flag_text(fields['flags'])}")
    if fields["low"]:
        text += f" low=0x{fields['low']:x}"
    return text


def signed64(word):
    return word - (1 << 64) if word >> 63 else word


def payload_names(word, count):
    rtype = word >> 60 & 0xF
    mode = word >> 56 & 0xF
    if rtype == REC_MEAS and count == 1:
        return ["interval_fs"]
    if rtype == REC_MEAS and count == 3:
        return ["duty" if mode == 5 else "freq", "high_fs", "period_fs"]
    if rtype == REC_SUM:
        return ["counts", "min", "max", "x0", "sum_d_lo", "sum_d_hi", "sum_sq_lo", "sum_sq_hi"]
    if rtype == REC_HIST:
        return [f"bins{4 * i}-{4 * i + 3}" for i in range(count)]
    if rtype == REC_CAL:
        return [f"bin{k}" for k in range(count)]
    return [f"beat{i}" for i in range(count)]


def beat_text(name, word):
    if name == "counts":
        return (f"valid={word & 0xFFFF} err={word >> 16 & 0xFFFF} code={word >> 32 & 0xFFFF}"
                f" retries={word >> 48 & 0xFFFF}")
    if name.startswith("bins"):
        return " ".join(str(word >> (16 * lane) & 0xFFFF) for lane in range(4))
    if name.startswith("bin"):
        text = f"bin={word >> 56 & 0xFF} hits={word >> 32 & 0xFFFFFF} center={word & 0x3FFFF}"
        return text + (f" reserved=0x{word >> 18 & 0x3FFF:x}" if word >> 18 & 0x3FFF else "")
    return f"{signed64(word)} (0x{word:016x})"


@dataclass
class Record:
    beats: list
    produced: int = 0
    context: str = ""
    kind: str = "exact"
    line: int = 0
    hits_log2: int = 0
    truth: float = None
    start: int = None

    def text(self):
        return header_text(self.beats[0])
