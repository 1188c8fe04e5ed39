# ============================================================================
# check_invariants.py : rules that hold for any stimulus
# ============================================================================

from dataclasses import dataclass, field
from fractions import Fraction

import tmu_model as tm
import tmu_records as rec
from tmu_case import parse_number

OPTION = "invariants"
EXACT_CAL = "exact-cal"
EXACT_TAGS = "exact-tags="
CAL_WAIT = "cal-wait"
MAX_PROBLEMS = 12

# ----------------------------------------------------------------------------
# End bound allowances in clocks
# ----------------------------------------------------------------------------
# The specification bounds the job from leaving the queue to its end. The
# cycles around that span are latencies that it leaves to the design, so the
# checker allows them generously: a hang still breaks the bound.
LEAVE_ALLOWANCE = 32
SLOT_ALLOWANCE = 64
PATH_ALLOWANCE = 256
SUMMARY_ALLOWANCE = 64

STATUS_BUSY = 1 << 0
STATUS_WAIT = 1 << 1
STATUS_LEVEL = 0xF << 2
STATUS_FULL = 1 << 6
STATUS_COLLECTING = 1 << 7
STATUS_PAUSED = 1 << 8
STATUS_PASS = 1 << 9
STATUS_PENDING = 1 << 10
STATUS_DEFINED = 0xFFF

SUMMARY_CODES = (rec.ERR_NONE, rec.ERR_MISSING_TRIGGER, rec.ERR_MISSING_EDGE, rec.ERR_ABORTED)
INFO_CODES = (0, 1, 2, 3, 5, 6, 7, 8, 9, 10, 11)
PAYLOAD_BEATS = {rec.REC_SUM: 8, rec.REC_HIST: 16, rec.REC_CAL: 256}


def options_ok(option):
    return option in (OPTION, EXACT_CAL, CAL_WAIT) or option.startswith(EXACT_TAGS)


def exact_tags(case):
    tags = set()
    for option in case.options:
        if option.startswith(EXACT_TAGS):
            tags.update(int(text, 16) for text in option[len(EXACT_TAGS):].split(",") if text)
    return tags


def measurement_beats(mode):
    return 3 if mode in (5, 6) else 1


def fits48(word):
    return rec.fits_signed(rec.signed64(word), rec.VALUE_W)


# ----------------------------------------------------------------------------
# Stimulus as the checker sees it
# ----------------------------------------------------------------------------
@dataclass
class PushedJob:
    tag: int
    mode: int
    trig: int
    report: int
    hist_shift: int
    reps: int
    timeout: int
    access: int
    epoch: int
    index: int
    meas: list = field(default_factory=list)
    summary: list = None
    summary_cycle: int = None
    hist_end: int = None

    @property
    def lines(self):
        return 3 if self.mode in (5, 6) else 2


@dataclass
class SeenRecord:
    beats: list
    cycles: list
    epoch: int
    cut: bool = False

    @property
    def header(self):
        return rec.decode_header(self.beats[0])


class Invariants:
    def __init__(self, case, out, model):
        self.case = case
        self.out = out
        self.model = model
        self.problems = []
        self.jobs = []
        self.by_tag = {}
        self.resets = []
        self.aborts = []
        self.flushes = []
        self.done_clears = []
        self.tready = [(0, "1")]
        self.reads = []
        self.pushes_by_epoch = {}
        self.cal_waits = []
        self.read_stimulus()
        self.records, self.partial = self.split()

    def fail(self, text):
        self.problems.append(text)

    # ------------------------------------------------------------------------
    # Case replay
    # ------------------------------------------------------------------------
    def read_stimulus(self):
        """Accepted pushes, aborts, flushes, resets, TREADY and read expectations in APB order."""
        regs = self.reset_registers()
        epoch = 0
        for cycle, index, command in self.model.commands:
            kind = command.kind
            args = command.args
            if kind == "reset":
                if args[0] == "main":
                    epoch += 1
                    self.resets.append((cycle, parse_number(args[1])))
                    regs = self.reset_registers()
                continue
            if kind == "tready":
                self.tready.append((cycle, args[0]))
                continue
            if kind in ("read", "read_err"):
                address = parse_number(args[0])
                self.reads.append((index, cycle, address, regs.get(address), epoch))
                continue
            if kind not in ("write", "write_strb", "write_err"):
                continue
            address = parse_number(args[0])
            data = parse_number(args[1])
            strobe = parse_number(args[2]) if kind == "write_strb" else 0xF
            if kind == "write_err":
                continue
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            if address in tm.STAGED_MASKS:
                regs[address] = ((regs[address] & ~lanes) | (data & lanes)) & tm.STAGED_MASKS[address]
            elif address == tm.REG_IRQ_STATUS and data & lanes & tm.IRQ_JOB_DONE:
                self.done_clears.append((cycle, epoch))
            elif address == tm.REG_CMD:
                bits = data & lanes
                if bits & tm.CMD_FLUSH:
                    self.flushes.append((cycle, epoch))
                if bits & tm.CMD_ABORT:
                    self.aborts.append(cycle)
                if bits & tm.CMD_PUSH:
                    self.push(regs, cycle, epoch)

    @staticmethod
    def reset_registers():
        regs = {address: 0 for address in tm.STAGED_MASKS}
        regs[tm.REG_PERIOD_FS] = tm.PERIOD_FS_RESET
        regs[tm.REG_TAP_NOMINAL] = tm.TAP_NOMINAL_RESET
        return regs

    def push(self, regs, cycle, epoch):
        control = regs[tm.REG_JOB_CTRL]
        reps = regs[tm.REG_JOB_REPS] & 0xFFFF
        job = PushedJob(tag=control >> 16 & 0xFF, mode=control & 7, trig=control >> 4 & 1,
                        report=control >> 5 & 1, hist_shift=control >> 8 & 0x3F, reps=reps,
                        timeout=regs[tm.REG_JOB_TIMEOUT], access=cycle, epoch=epoch, index=len(self.jobs))
        if job.tag in self.by_tag:
            self.fail(f"case: tag 0x{job.tag:02x} pushed twice, tags must be unique under '{OPTION}'")
        if job.mode == 7 or job.reps == 0 or job.timeout == 0:
            self.fail(f"case: push of tag 0x{job.tag:02x} in cycle {cycle} expects no PSLVERR for an invalid job")
        self.jobs.append(job)
        self.by_tag[job.tag] = job
        self.pushes_by_epoch.setdefault(epoch, []).append(job)

    def may_be_flushed(self, job):
        """True when a FLUSH may have found the job still in the queue.

        A job leaves the queue within LEAVE_ALLOWANCE clocks of its push and
        of the end of the job ahead of it, which is before that job's summary.
        """
        ahead = self.jobs[job.index - 1] if job.index else None
        if ahead is not None and ahead.epoch != job.epoch:
            ahead = None
        for cycle, epoch in self.flushes:
            if epoch != job.epoch or cycle <= job.access:
                continue
            if ahead is not None and ahead.summary_cycle is None:
                return True
            ready = max(job.access, ahead.summary_cycle if ahead is not None else 0)
            if ready + LEAVE_ALLOWANCE >= cycle:
                return True
        return False

    def epoch_of(self, cycle):
        return sum(1 for reset, _ in self.resets if reset <= cycle)

    def epoch_ready(self, epoch):
        if epoch == 0:
            return 8 + tm.PREADY_AFTER_RELEASE
        cycle, length = self.resets[epoch - 1]
        return cycle + length + tm.PREADY_AFTER_RELEASE

    def stall_cycles(self, first, last):
        """Cycles in [first, last] in which TREADY was low or random."""
        total = 0
        points = self.tready + [(last + 1, "1")]
        for (begin, value), (end, _) in zip(points, points[1:]):
            if value == "1":
                continue
            low = max(begin, first)
            high = min(end, last + 1)
            total += max(0, high - low)
        return total

    # ------------------------------------------------------------------------
    # Records, cut at every main reset
    # ------------------------------------------------------------------------
    def split(self):
        records = []
        current = []
        resets = [cycle for cycle, _ in self.resets]
        for cycle, data, last in self.out.beats:
            if current:
                started = current[0][0]
                if any(started <= reset <= cycle for reset in resets):
                    records.append(SeenRecord([d for _, d in current], [c for c, _ in current],
                                              self.epoch_of(started), cut=True))
                    current = []
            current.append((cycle, data))
            if last:
                records.append(SeenRecord([d for _, d in current], [c for c, _ in current],
                                          self.epoch_of(current[0][0])))
                current = []
        return records, current

    # ------------------------------------------------------------------------
    # Single records
    # ------------------------------------------------------------------------
    def record_form(self, record, where):
        """Header fields and beat count that every record type must have."""
        fields = record.header
        rtype = fields["type"]
        beats = len(record.beats) - 1
        if fields["low"]:
            self.fail(f"{where}: header bits 12:0 are 0x{fields['low']:x}")
        if rtype == rec.REC_MEAS:
            if fields["mode"] > 6:
                self.fail(f"{where}: measurement of mode {fields['mode']}")
            want = measurement_beats(fields["mode"])
        elif rtype in PAYLOAD_BEATS:
            want = PAYLOAD_BEATS[rtype]
        else:
            self.fail(f"{where}: record type {rtype}")
            return False
        if fields["beats"] != want:
            self.fail(f"{where}: BEATS {fields['beats']}, {want} for this record")
        if record.cut:
            if beats >= want:
                self.fail(f"{where}: record cut by a main reset after all {beats} payload beats without TLAST")
            return False
        if beats != want:
            self.fail(f"{where}: {beats} payload beats before TLAST, {want} for this record")
            return False
        return True

    def check_measurement(self, record, job, where):
        fields = record.header
        flags = fields["flags"]
        if fields["mode"] != job.mode:
            self.fail(f"{where}: mode {fields['mode']}, the job has mode {job.mode}")
        if flags & rec.FLAG_GUARD:
            self.fail(f"{where}: guard flag set")
        if fields["code"] != rec.flags_code(flags):
            self.fail(f"{where}: code {fields['code']} with flags {rec.flag_text(flags)}")
        if fields["edge"]:
            self.fail(f"{where}: EDGE {fields['edge']} in a measurement")
        if not 1 <= fields["rep"] <= job.reps:
            self.fail(f"{where}: REP {fields['rep']} outside 1 to REPS {job.reps}")
        payload = record.beats[1:]
        if job.mode <= 4:
            if not fits48(payload[0]):
                self.fail(f"{where}: interval 0x{payload[0]:016x} is not a sign-extended 48-bit value")
            return
        ratio, high, whole = payload
        for name, word in (("high time", high), ("period", whole)):
            if not fits48(word):
                self.fail(f"{where}: {name} 0x{word:016x} is not a sign-extended 48-bit value")
        high = rec.signed64(high)
        whole = rec.signed64(whole)
        if flags & rec.FLAG_RANGE:
            if ratio:
                self.fail(f"{where}: range error with a first payload beat of {ratio}")
            return
        if whole <= 0 or high < 0:
            self.fail(f"{where}: high time {high} fs and period {whole} fs without a range error")
            return
        if job.mode == 5:
            want = rec.round_away(Fraction((1 << 16) * high, whole))
        else:
            want = rec.round_away(Fraction(10**15 * (1 << 16), whole))
        if want >= 1 << (rec.VALUE_W - 1):
            self.fail(f"{where}: ratio {want} is out of range but no range error is flagged")
        elif ratio != want:
            name = "duty" if job.mode == 5 else "frequency"
            self.fail(f"{where}: {name} {ratio}, high time {high} fs and period {whole} fs give {want}")

    def check_summary(self, record, job, where):
        fields = record.header
        done = fields["rep"]
        code = fields["code"]
        if fields["mode"] != job.mode:
            self.fail(f"{where}: mode {fields['mode']}, the job has mode {job.mode}")
        if code not in SUMMARY_CODES:
            self.fail(f"{where}: end code {code}")
        if fields["flags"] & rec.FLAG_GUARD:
            self.fail(f"{where}: guard flag set")
        if code == rec.ERR_MISSING_EDGE:
            if fields["edge"] >= job.lines:
                self.fail(f"{where}: EDGE {fields['edge']} in a mode with {job.lines} lines")
        elif fields["edge"]:
            self.fail(f"{where}: EDGE {fields['edge']} with end code {code}")
        if code == rec.ERR_NONE and done != job.reps:
            self.fail(f"{where}: completed with {done} measurements, REPS is {job.reps}")
        if code != rec.ERR_NONE and done >= job.reps:
            self.fail(f"{where}: end code {code} after {done} measurements of REPS {job.reps}")
        if code == rec.ERR_MISSING_TRIGGER and (not job.trig or done):
            self.fail(f"{where}: missing trigger with TRIG_WAIT {job.trig} after {done} measurements")
        if code == rec.ERR_ABORTED:
            cycle = record.cycles[0]
            if not any(job.access < abort < cycle for abort in self.aborts):
                self.fail(f"{where}: aborted, but no ABORT was written between the push and the summary")
        counts = record.beats[1]
        valid = counts & 0xFFFF
        excluded = counts >> 16 & 0xFFFF
        coded = counts >> 32 & 0xFFFF
        if valid + excluded != done & 0xFFFF:
            self.fail(f"{where}: {valid} valid and {excluded} excluded of {done} measurements")
        if coded > done:
            self.fail(f"{where}: {coded} code errors in {done} measurements")
        payload = record.beats[2:]
        if valid == 0:
            if any(payload):
                self.fail(f"{where}: no valid measurement but nonzero statistics")
            return
        low, high, first = (rec.signed64(word) for word in payload[:3])
        sum_dev = rec.wrap_signed(payload[3] | payload[4] << 64, 128)
        sum_sq = payload[5] | payload[6] << 64
        if not low <= first <= high:
            self.fail(f"{where}: x0 {first} outside min {low} and max {high}")
        if payload[6] >> 48:
            self.fail(f"{where}: sum of d squared bits 127:112 not zero")
        spread = high - low
        if abs(sum_dev) > valid * spread or sum_sq > valid * spread * spread:
            self.fail(f"{where}: sums exceed what {valid} values from {low} to {high} can give")
        if sum_dev * sum_dev > valid * sum_sq:
            self.fail(f"{where}: sum of d {sum_dev} and sum of d squared {sum_sq} are inconsistent")

    def check_histogram(self, record, summary, job, where):
        fields = record.header
        head = rec.decode_header(summary.beats[0])
        valid = summary.beats[1] & 0xFFFF
        if fields["tag"] != job.tag or fields["mode"] != job.mode:
            self.fail(f"{where}: histogram of tag {fields['tag']} mode {fields['mode']} after the summary of"
                      f" tag {job.tag} mode {job.mode}")
        if fields["rep"] != valid:
            self.fail(f"{where}: histogram REP {fields['rep']}, the summary counts {valid} valid")
        if fields["code"] != head["code"] or fields["edge"] != head["edge"] or fields["flags"]:
            self.fail(f"{where}: histogram code {fields['code']} edge {fields['edge']} flags {fields['flags']},"
                      f" summary code {head['code']} edge {head['edge']}")
        bins = [word >> (16 * lane) & 0xFFFF for word in record.beats[1:] for lane in range(4)]
        if max(bins) < 0xFFFF and sum(bins) != valid:
            self.fail(f"{where}: histogram holds {sum(bins)} counts, the summary {valid} valid")
        if valid:
            low, high, first = (rec.signed64(word) for word in summary.beats[2:5])
            for value in (low, first, high):
                index = min(max(((value - first) >> job.hist_shift) + 32, 0), 63)
                if not bins[index]:
                    self.fail(f"{where}: bin {index} of value {value} is empty")
                    break

    def check_stats(self, job, summary, histogram, where):
        """With REPORT, statistics recomputed from the job's own measurement records."""
        stats = rec.Stats()
        for record in job.meas:
            fields = record.header
            stats.add(rec.signed64(record.beats[1]), fields["flags"], job.hist_shift)
        stats.retries = summary.beats[1] >> 48
        head = rec.decode_header(summary.beats[0])
        want = [rec.header(rec.REC_SUM, job.mode, job.tag, stats.done, 8, head["code"], head["edge"], stats.flags)]
        want += stats.summary_payload()
        if summary.beats != want:
            self.fail(f"{where}: summary differs from the statistics of its {len(job.meas)} measurement records")
            for index, (seen, expected) in enumerate(zip(summary.beats, want)):
                if seen != expected:
                    self.fail(f"  beat {index}: seen 0x{seen:016x}, from the records 0x{expected:016x}")
                    break
        if histogram.beats[1:] != stats.hist_payload():
            self.fail(f"{where}: histogram differs from the bins of its measurement records")

    def check_cal(self, record, where):
        fields = record.header
        if fields["mode"] > 2 or fields["tag"] or fields["rep"] or fields["code"] or fields["edge"] or fields["flags"]:
            self.fail(f"{where}: calibration header {rec.header_text(record.beats[0])}")
            return
        hits = []
        centers = []
        for k, word in enumerate(record.beats[1:]):
            if word >> 56 != k or word >> 18 & 0x3FFF:
                self.fail(f"{where}: beat {k} holds bin {word >> 56} or nonzero reserved bits")
                return
            hits.append(word >> 32 & 0xFFFFFF)
            centers.append(word & 0x3FFFF)
        hits_log2 = self.case.hits_log2
        if sum(hits) != 1 << hits_log2:
            self.fail(f"{where}: {sum(hits)} hits, {1 << hits_log2} expected")
            return
        if centers != rec.cal_table(hits, hits_log2):
            self.fail(f"{where}: centers do not follow from the reported hits")
        if EXACT_CAL in self.case.options:
            truth = self.model.macro.cal_histogram(fields["mode"], hits_log2)
            if truth is None or [int(h) for h in truth] != hits:
                self.fail(f"{where}: hits differ from the oscillator histogram of an undisturbed collection")

    # ------------------------------------------------------------------------
    # Order, completeness and the end bound
    # ------------------------------------------------------------------------
    def check_sequence(self):
        epochs = max([len(self.resets)] + [r.epoch for r in self.records])
        for epoch in range(epochs + 1):
            records = [r for r in self.records if r.epoch == epoch]
            self.check_epoch(epoch, records, ended_by_reset=epoch < len(self.resets))
        if self.partial:
            self.fail(f"{len(self.partial)} beats after the last TLAST, first in cycle {self.partial[0][0]}")

    def check_epoch(self, epoch, records, ended_by_reset):
        jobs = self.pushes_by_epoch.get(epoch, [])
        position = 0
        current = None
        summary = None
        cal_line = 0
        for number, record in enumerate(records):
            where = f"record in cycle {record.cycles[0]}"
            complete = self.record_form(record, where)
            fields = record.header
            rtype = fields["type"]
            if summary is not None:
                job, head = summary
                summary = None
                if rtype == rec.REC_HIST:
                    if complete:
                        self.check_histogram(record, head, job, where)
                        job.hist_end = record.cycles[-1]
                        if job.report:
                            self.check_stats(job, head, record, where)
                    continue
                self.fail(f"{where}: {rec.header_text(record.beats[0])} where the histogram of tag"
                          f" 0x{job.tag:02x} must follow its summary")
            if rtype == rec.REC_CAL:
                if complete:
                    self.check_cal(record, where)
                if fields["mode"] != cal_line:
                    self.fail(f"{where}: calibration record of line {fields['mode']} where line {cal_line} is next")
                cal_line = (fields["mode"] + 1) % 3
                continue
            if rtype not in (rec.REC_MEAS, rec.REC_SUM, rec.REC_HIST):
                continue
            job = self.by_tag.get(fields["tag"])
            if job is None or job.epoch != epoch or job.index < (jobs[position].index if position < len(jobs)
                                                                 else 1 << 30):
                self.fail(f"{where}: {rec.header_text(record.beats[0])} belongs to no pending job")
                continue
            if current is not None and job is not current:
                self.fail(f"{where}: tag 0x{job.tag:02x} sends records before tag 0x{current.tag:02x} has ended")
                current = None
            if current is None:
                skipped = [other for other in jobs[position:] if other.index < job.index]
                for other in skipped:
                    if not self.may_be_flushed(other):
                        self.fail(f"{where}: tag 0x{job.tag:02x} sends records, but the earlier tag"
                                  f" 0x{other.tag:02x} has no end record")
                position += len(skipped)
                current = job
            if rtype == rec.REC_HIST:
                self.fail(f"{where}: histogram of tag 0x{job.tag:02x} without its summary")
                continue
            if rtype == rec.REC_MEAS:
                if not job.report:
                    self.fail(f"{where}: measurement record of tag 0x{job.tag:02x}, which has REPORT off")
                if not complete:
                    continue
                self.check_measurement(record, job, where)
                if fields["rep"] != len(job.meas) + 1:
                    self.fail(f"{where}: REP {fields['rep']} after {len(job.meas)} measurement records")
                job.meas.append(record)
                continue
            if not complete:
                continue
            self.check_summary(record, job, where)
            if job.report and fields["rep"] != len(job.meas):
                self.fail(f"{where}: {fields['rep']} measurements done, {len(job.meas)} measurement records sent")
            job.summary = record.beats
            job.summary_cycle = record.cycles[0]
            summary = (job, record)
            position += 1
            current = None
        if ended_by_reset:
            return
        if summary is not None:
            self.fail(f"summary of tag 0x{summary[0].tag:02x} has no histogram")
        for job in jobs[position:]:
            if not self.may_be_flushed(job):
                self.fail(f"tag 0x{job.tag:02x} pushed in cycle {job.access} has no end record by the end"
                          f" of the run (cycle {self.out.done})")

    def check_bounds(self):
        beats = [cycle for cycle, _, _ in self.out.beats]
        previous_end = {}
        for job in self.jobs:
            if job.summary_cycle is None:
                continue
            ready = max(self.epoch_ready(job.epoch), previous_end.get(job.epoch, 0))
            first = max(job.access + 1, ready)
            done = rec.decode_header(job.summary[0])["rep"]
            end = job.summary_cycle
            waits = sum(1 for cycle in beats if first < cycle < end) + self.stall_cycles(first, end)
            bound = (first + LEAVE_ALLOWANCE + tm.SETTLE_CYCLES + (job.timeout + 1) * job.trig
                     + job.reps * (job.timeout + 1) + SLOT_ALLOWANCE * done + PATH_ALLOWANCE + waits)
            if end > bound:
                self.fail(f"summary of tag 0x{job.tag:02x} in cycle {end}, bound {bound} from cycle {first}"
                          f" (REPS {job.reps}, TIMEOUT {job.timeout}, {waits} stream cycles)")
            if job.hist_end is not None:
                previous_end[job.epoch] = job.hist_end

    def check_priority(self):
        """A calibration record does not overtake a summary whose end token has been taken.

        JOB_DONE read set after a clear that followed every earlier job's
        summary shows that the statistics unit has taken this job's end
        token, so its summary waits there as a statistics record.
        """
        done_reads = [(cycle, seen[2] & tm.IRQ_JOB_DONE) for (_, cycle, address, _, _), seen
                      in zip(self.reads, self.out.reads) if address == tm.REG_IRQ_STATUS and not seen[3]]
        cal_starts = [r.cycles[0] for r in self.records if r.header["type"] == rec.REC_CAL]
        for job in self.jobs:
            if job.summary_cycle is None:
                continue
            earlier = [other for other in self.jobs if other.epoch == job.epoch and other.index < job.index]
            clears = [cycle for cycle, epoch in self.done_clears if epoch == job.epoch
                      and all(other.summary_cycle is not None and other.summary_cycle < cycle for other in earlier)
                      and cycle < job.summary_cycle]
            if not clears:
                continue
            taken = next((cycle for cycle, done in done_reads if done and clears[0] < cycle < job.summary_cycle), None)
            if taken is None:
                continue
            late = [cycle for cycle in cal_starts if taken + SUMMARY_ALLOWANCE < cycle < job.summary_cycle]
            if late:
                self.fail(f"calibration record in cycle {late[0]} goes ahead of the summary of tag 0x{job.tag:02x}"
                          f" (cycle {job.summary_cycle}), whose end token JOB_DONE showed taken by cycle {taken}")

    def check_cal_wait(self):
        """Beats of other records that the stream accepts while each calibration record waits.

        The first record of a pass is counted from the last hit of its
        collection, and every further one from the last beat of the record
        before it. CAL_PASS must stay set while a record of the pass waits.
        """
        passes = [done for done, report in self.model.pass_log if report]
        beats = [cycle for cycle, _, _ in self.out.beats]
        since = None
        pass_index = 0
        windows = []
        for record in self.records:
            if record.header["type"] != rec.REC_CAL:
                continue
            where = f"calibration record in cycle {record.cycles[0]}"
            if record.cut or record.epoch:
                self.fail(f"{where}: '{CAL_WAIT}' expects no main reset")
                return
            line = record.header["mode"]
            if line == 0:
                if pass_index >= len(passes):
                    self.fail(f"{where}: line 0 record beyond the {len(passes)} passes with records of the model")
                    return
                since = passes[pass_index]
                pass_index += 1
                limit = tm.CAL_WAIT_LIMIT_FIRST
                first = since
            elif since is None:
                self.fail(f"{where}: line {line} record without the line 0 record of its pass")
                return
            else:
                limit = tm.CAL_WAIT_LIMIT
            header = record.cycles[0]
            count = sum(1 for cycle in beats if since < cycle < header)
            if line == 2:
                windows.append((first, header))
            self.cal_waits.append((line, count, header - since))
            if count > limit:
                self.fail(f"{where}: line {line} waited {header - since} clocks while the stream accepted"
                          f" {count} beats of other records, limit {limit}")
            since = record.cycles[-1]
        if pass_index != len(passes):
            self.fail(f"{len(passes)} passes with records in the model, {pass_index} line 0 records seen")
        for (_, cycle, address, _, _), seen in zip(self.reads, self.out.reads):
            if address != tm.REG_STATUS or seen[3]:
                continue
            if any(first < cycle < last for first, last in windows):
                if not seen[2] & STATUS_PASS or seen[2] & STATUS_COLLECTING:
                    self.fail(f"read of STATUS in cycle {cycle}: 0x{seen[2]:03x} while calibration records"
                              f" wait, CAL_PASS set and CAL_COLLECTING clear expected")

    # ------------------------------------------------------------------------
    # Register reads
    # ------------------------------------------------------------------------
    def check_reads(self):
        last_jobs_done = {}
        for (index, cycle, address, staged, epoch), seen in zip(self.reads, self.out.reads):
            _, _, data, slverr = seen
            where = f"read of 0x{address:03x} in cycle {cycle}"
            if slverr:
                continue
            if staged is not None:
                if data != staged:
                    self.fail(f"{where}: 0x{data:08x}, last written 0x{staged:08x}")
            elif address == tm.REG_ID:
                if data != tm.ID_VALUE:
                    self.fail(f"{where}: ID 0x{data:08x}")
            elif address == tm.REG_CMD:
                if data:
                    self.fail(f"{where}: CMD reads 0x{data:08x}")
            elif address == tm.REG_STATUS:
                self.check_status(where, data)
            elif address == tm.REG_IRQ_STATUS:
                if data >> 6:
                    self.fail(f"{where}: IRQ_STATUS 0x{data:08x} has reserved bits")
            elif address == tm.REG_ERR_INFO:
                self.check_err_info(where, data, epoch)
            elif address == tm.REG_ERR_FLAGS:
                if data & ~0xFFE or data & 1 << rec.ERR_GUARD:
                    self.fail(f"{where}: ERR_FLAGS 0x{data:08x} sets bit 0, bit 4 or a reserved bit")
            elif address == tm.REG_MISSED_TRIG:
                if data >> 16:
                    self.fail(f"{where}: MISSED_TRIG 0x{data:08x}")
            elif address == tm.REG_CAL_HITS:
                if data > 1 << self.case.hits_log2:
                    self.fail(f"{where}: CAL_HITS {data} above {1 << self.case.hits_log2}")
            elif address == tm.REG_JOBS_DONE:
                low = sum(1 for job in self.jobs if job.epoch == epoch and job.summary_cycle is not None
                          and job.summary_cycle < cycle)
                high = sum(1 for job in self.jobs if job.epoch == epoch and job.access < cycle)
                if not low <= data <= high or data < last_jobs_done.get(epoch, 0):
                    self.fail(f"{where}: JOBS_DONE {data}, {low} summaries sent and {high} jobs pushed before it")
                last_jobs_done[epoch] = data
        self.check_drain()

    def check_drain(self):
        """The last STATUS read comes after every push and record and finds the block idle."""
        status = [(cycle, seen[2]) for (_, cycle, address, _, _), seen in zip(self.reads, self.out.reads)
                  if address == tm.REG_STATUS and not seen[3]]
        last_beat = self.out.beats[-1][0] if self.out.beats else 0
        latest = max([job.access for job in self.jobs] + [last_beat])
        if not status or status[-1][0] <= latest:
            self.fail(f"no STATUS read after the last push and the last beat (cycle {latest}) to show the drain")
            return
        cycle, data = status[-1]
        busy = STATUS_BUSY | STATUS_WAIT | STATUS_LEVEL | STATUS_FULL | STATUS_PASS | STATUS_PENDING
        if data & busy:
            self.fail(f"last STATUS read in cycle {cycle} gives 0x{data:03x}, the run has not drained")

    def check_status(self, where, data):
        level = (data & STATUS_LEVEL) >> 2
        problems = []
        if data & ~STATUS_DEFINED:
            problems.append("reserved bits set")
        if level > tm.QUEUE_DEPTH:
            problems.append(f"QUEUE_LEVEL {level}")
        if bool(data & STATUS_FULL) != (level == tm.QUEUE_DEPTH):
            problems.append("QUEUE_FULL disagrees with QUEUE_LEVEL")
        if data & STATUS_WAIT and not data & STATUS_BUSY:
            problems.append("WAIT_TRIG without BUSY")
        if data & STATUS_PAUSED and not data & STATUS_COLLECTING:
            problems.append("CAL_PAUSED without CAL_COLLECTING")
        if data & STATUS_COLLECTING and data & STATUS_PASS:
            problems.append("CAL_COLLECTING with CAL_PASS")
        if problems:
            self.fail(f"{where}: STATUS 0x{data:08x}, " + ", ".join(problems))

    def check_err_info(self, where, data, epoch):
        code = data & 0xF
        edge = data >> 4 & 3
        tag = data >> 8 & 0xFF
        rep = data >> 16
        if code not in INFO_CODES or data >> 6 & 3:
            self.fail(f"{where}: ERR_INFO 0x{data:08x} has code {code} or reserved bits")
            return
        if code == 0 and data:
            self.fail(f"{where}: ERR_INFO 0x{data:08x} without a code")
        if edge and code != rec.ERR_MISSING_EDGE:
            self.fail(f"{where}: ERR_INFO EDGE {edge} with code {code}")
        if code in (rec.ERR_BAD_ADDR, rec.ERR_MISSED_TRIGGER) and (tag or rep):
            self.fail(f"{where}: ERR_INFO code {code} with TAG {tag} and REP {rep}")
        if code in (rec.ERR_MISSING_TRIGGER, rec.ERR_MISSING_EDGE, rec.ERR_ABORTED, rec.ERR_RANGE,
                    rec.ERR_CODE, rec.ERR_COARSE):
            job = self.by_tag.get(tag)
            if job is None or job.epoch != epoch:
                self.fail(f"{where}: ERR_INFO code {code} names tag 0x{tag:02x}, not pushed since the last reset")
            elif rep > job.reps or (code in (rec.ERR_RANGE, rec.ERR_CODE, rec.ERR_COARSE) and rep == 0):
                self.fail(f"{where}: ERR_INFO code {code} REP {rep} for REPS {job.reps}")

    # ------------------------------------------------------------------------
    # Jobs the model can predict
    # ------------------------------------------------------------------------
    def check_exact(self):
        for tag in sorted(exact_tags(self.case)):
            if tag not in self.by_tag:
                self.fail(f"exact tag 0x{tag:02x} is never pushed")
                continue
            want = [r for r in self.model.records if r.beats[0] >> 60 != rec.REC_CAL and r.beats[0] >> 48 & 0xFF == tag]
            seen = [r for r in self.records if not r.cut and r.header["type"] != rec.REC_CAL and r.header["tag"] == tag]
            for expected, record in zip(want, seen):
                if expected.kind != "exact":
                    self.fail(f"tag 0x{tag:02x}: the model cannot predict {expected.text()}")
                    break
                if expected.beats != record.beats:
                    self.fail(f"tag 0x{tag:02x}, record in cycle {record.cycles[0]}: {expected.context}")
                    self.fail(f"  expected {expected.text()}")
                    self.fail(f"  seen     {rec.header_text(record.beats[0])}")
                    for index, (a, b) in enumerate(zip(expected.beats, record.beats)):
                        if index and a != b:
                            self.fail(f"  beat {index}: expected 0x{a:016x}, seen 0x{b:016x}")
                            break
                    break
            else:
                if len(want) != len(seen):
                    self.fail(f"tag 0x{tag:02x}: {len(want)} records predicted, {len(seen)} seen")

    def run(self):
        self.check_sequence()
        self.check_bounds()
        self.check_priority()
        self.check_reads()
        self.check_exact()
        if CAL_WAIT in self.case.options:
            self.check_cal_wait()
        return self.problems


    def outline(self):
        """Counts of what the run exercised, for the pass line."""
        ended = [job for job in self.jobs if job.summary is not None]
        codes = {}
        for job in ended:
            code = rec.decode_header(job.summary[0])["code"]
            codes[code] = codes.get(code, 0) + 1
        measured = sum(rec.decode_header(job.summary[0])["rep"] for job in ended)
        retries = sum(job.summary[1] >> 48 for job in ended)
        cals = sum(1 for r in self.records if not r.cut and r.header["type"] == rec.REC_CAL)
        cut = sum(1 for r in self.records if r.cut)
        text = ", ".join(f"{count} with code {code}" for code, count in sorted(codes.items()))
        outline = (f"{len(ended)} of {len(self.jobs)} jobs ended ({text}), {measured} measurements,"
                   f" {retries} discarded attempts, {cals} calibration records, {cut} cut by a reset,"
                   f" {len(exact_tags(self.case))} jobs exact")
        if self.cal_waits:
            waits = ", ".join(f"line {line} {count} beats in {clocks} clocks" for line, count, clocks in self.cal_waits)
            outline += f", calibration waits: {waits}"
        return outline


def check(case, out, model):
    """Problems of a run under the invariant rules, the first MAX_PROBLEMS of them, and an outline."""
    checker = Invariants(case, out, model)
    problems = checker.run()
    if len(problems) > MAX_PROBLEMS:
        problems = problems[:MAX_PROBLEMS] + [f"({len(problems) - MAX_PROBLEMS} further problems not shown)"]
    return problems, checker.outline()
