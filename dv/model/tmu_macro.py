# ============================================================================
# tmu_macro.py : timing macro, pins and oscillator physics
# ============================================================================

import bisect

import numpy as np

from tmu_case import NUM_TAPS

INFINITY = 1 << 80
NONMONO_WINDOW = 8


class Macro:
    def __init__(self, case, out):
        self.case = case
        self.period = case.period
        self.window = case.window
        self.offset = case.offset
        self.skew = case.skew
        self.cum = [np.cumsum(np.array(d, dtype=np.int64)) for d in case.taps]
        self.cum_list = [c.tolist() for c in self.cum]
        self.meta_tap = {}
        for (line, cycle, tap), value in out.meta_tap.items():
            self.meta_tap.setdefault((line, cycle), []).append((tap, value))
        self.meta_sync = out.meta_sync

    # ------------------------------------------------------------------------
    # Levels
    # ------------------------------------------------------------------------
    def osc_phase(self, edge):
        phase0, num, den = self.case.osc
        return (phase0 + (edge * self.period * num) // den) % self.period

    def osc_level(self, time):
        period = self.period
        edge = time // period + 1
        for n in (edge, edge - 1):
            rise = n * period - self.osc_phase(n)
            if rise <= time:
                return int(time - rise < period // 2)
        return 0

    def level(self, source, time):
        if source is None:
            return 0
        if source[0] == "osc":
            return self.osc_level(time)
        _, channel, invert = source
        return self.case.pin_level(channel, time) ^ invert

    def next_change(self, source, time):
        """First time after `time` at which the level of `source` may change."""
        if source is None:
            return INFINITY
        if source[0] == "osc":
            return time + 1
        times = self.case.pin_times[source[1]]
        index = bisect.bisect_right(times, time)
        return times[index] if index < len(times) else INFINITY

    def high_intervals(self, source, start, stop):
        """Half-open intervals inside [start, stop) where the level is high."""
        intervals = []
        if source is None:
            return intervals
        if source[0] == "osc":
            time = start
            while time < stop:
                step = min(stop, time + self.period // 64)
                if self.osc_level(time):
                    intervals.append([time, step])
                time = step
            return intervals
        _, channel, invert = source
        times = self.case.pin_times[channel]
        level = self.case.pin_level(channel, start) ^ invert
        begin = start if level else None
        index = bisect.bisect_right(times, start)
        while index < len(times) and times[index] < stop:
            new_level = self.case.pin_levels[channel][index] ^ invert
            if new_level and begin is None:
                begin = times[index]
            elif not new_level and begin is not None:
                intervals.append([begin, times[index]])
                begin = None
            index += 1
        if begin is not None:
            intervals.append([begin, stop])
        return intervals

    # ------------------------------------------------------------------------
    # Synchronizer samples
    # ------------------------------------------------------------------------
    def sample_main(self, line, edge, source):
        key = ("main", line, edge)
        if key in self.meta_sync:
            return self.meta_sync[key]
        return self.level(source, edge * self.period - self.offset)

    def sample_ps(self, line, edge, source):
        key = ("ps", line, edge)
        if key in self.meta_sync:
            return self.meta_sync[key]
        return self.level(source, edge * self.period + self.period // 4 + self.skew - self.offset)

    # ------------------------------------------------------------------------
    # Captured words
    # ------------------------------------------------------------------------
    def word(self, line, edge, source, open_time):
        """Tap states of one line sampled at clock edge `edge`, gate open from open_time."""
        now = edge * self.period
        cum = self.cum_list[line]
        bits = np.zeros(NUM_TAPS, dtype=np.uint8)
        start = max(open_time, now - cum[-1])
        if start <= now:
            for begin, end in self.high_intervals(source, start, now + 1):
                first = bisect.bisect_right(cum, now - end)
                last = bisect.bisect_right(cum, now - begin)
                bits[first:last] = 1
        for tap, value in self.meta_tap.get((line, edge), []):
            bits[tap] = value
        return bits

    def first_rise_after(self, source, time):
        """Time of the first rising level change after `time`, or the gate time if high."""
        if self.level(source, time):
            return time
        probe = time
        while True:
            probe = self.next_change(source, probe)
            if probe >= INFINITY:
                return INFINITY
            if self.level(source, probe):
                return probe

    # ------------------------------------------------------------------------
    # Calibration
    # ------------------------------------------------------------------------
    def osc_is_periodic(self, hits_log2):
        _, num, den = self.case.osc
        return ((1 << hits_log2) * num) % den == 0

    def cal_histogram(self, line, hits_log2):
        """Hits of 2^H consecutive oscillator words, or None if they depend on the start."""
        if not self.osc_is_periodic(hits_log2):
            return None
        phase0, num, den = self.case.osc
        edges = np.arange(1 << hits_log2, dtype=np.int64)
        phases = (phase0 + ((edges * num) % den) * self.period // den) % self.period
        counts = np.searchsorted(self.cum[line], phases, side="right")
        counts = np.minimum(counts, NUM_TAPS - 1)
        return np.bincount(counts, minlength=NUM_TAPS).astype(np.int64)

    def true_centers(self, line):
        """Bin centers in 2^-16 T from the tap delays, the straddling bin cut at T."""
        cum = self.cum[line].astype(np.float64)
        low = np.concatenate(([0.0], cum[:-1]))
        high = np.minimum(cum, float(self.period))
        return (low + high) / 2.0 * 65536.0 / self.period, low < self.period


def decode_word(bits):
    """Ones count, non-monotone flag and overrun flag of one word."""
    count = int(bits.sum())
    ones = np.flatnonzero(bits)
    zeros = np.flatnonzero(bits == 0)
    nonmono = bool(len(ones) and len(zeros) and ones[-1] - zeros[0] > NONMONO_WINDOW)
    overrun = bool(bits[NUM_TAPS - 1])
    return count, nonmono, overrun
