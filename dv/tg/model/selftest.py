#!/usr/bin/env python3
# ============================================================================
# selftest.py : self-tests of the timing generator model
# ============================================================================

import contextlib
import io
import os
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check  # noqa: E402
from tg_case import Apb, ApbLog, Case, Log, parse_case, write_case  # noqa: E402
from tg_model import (  # noqa: E402
    ACT_HIGH, ACT_LOW, ACT_OFF, C0, CAUSE_FULL, CAUSE_ORDER, CAUSE_PAST, CH, CL,
    CM, D0, D1, E1, E3, KEEP, LEAD, MASK, EventQueue, Instance, Search, deskew_of,
    issue_cycle, result_cycle, round_edge)

T16 = 1 << 16
RESET_RELEASE = 4
TIMING_WAIT = 2


# ----------------------------------------------------------------------------
# Scenario helpers
# ----------------------------------------------------------------------------
def timing_addr(pin, tset, word):
    return 0x1000 + 0x800 * pin + 0x20 * tset + 4 * word


def codes(values):
    return sum(code << (3 * pin) for pin, code in enumerate(values))


def write(cycle, addr, data, strb=0xF):
    return Apb(0, cycle, True, addr, data, strb)


def read(cycle, addr):
    return Apb(0, cycle, False, addr)


def timing_set(tset, offsets, config=0, cycle=5, pins=range(8)):
    return [write(cycle, timing_addr(pin, tset, word), value)
            for pin in pins for word, value in enumerate(list(offsets) + [config])]


def scenario(apbs, vecs, end, starts=(), rst=((0, 0), (RESET_RELEASE, 1))):
    """Case and log of instance 0, with APB completions as a testbench would give them."""
    case = Case(name="selftest", cycles=end)
    case.apb = list(apbs)
    case.vec = [(0, cycle, word) for cycle, word in vecs]
    case.start = list(starts)
    log = Log(end=end, rst=[(0, cycle, value) for cycle, value in rst], start=list(starts))
    probe = Instance(0, case, log)
    previous = -1
    for item in case.apb:
        done = probe.ready_from(max(item.cycle, previous + 1) + 1)
        if probe.decode(item.addr) and probe.decode(item.addr)[0] == "timing":
            done += TIMING_WAIT
        log.apb.append(ApbLog(0, done, item.write, item.addr, item.data, item.strb, 0, 0))
        previous = done
    return case, log


def simulate(case, log, responder=None):
    instance = Instance(0, case, log, responder=responder)
    return instance, instance.run()


def reads(log, out):
    """{(addr, cycle): rdata} of the predicted reads."""
    return {(item.addr, item.cycle): expect.rdata
            for item, expect in zip(log.apb, out.apb) if not item.write}


def start_cycle(log):
    return next(item.cycle for item in log.apb if item.write and item.addr == 0x04
                and item.wdata == 2)


# ----------------------------------------------------------------------------
# Time arithmetic
# ----------------------------------------------------------------------------
def test_rounding():
    assert round_edge(0) == (0, 0)
    assert round_edge(127) == (0, 0)
    assert round_edge(128) == (0, 1), "a tie rounds up"
    assert round_edge(256 + 127) == (0, 1)
    assert round_edge(T16 - 129) == (0, 255)
    assert round_edge(T16 - 128) == (1, 0), "a rounding carry moves to the next cycle"
    assert round_edge(7 * T16 + 3 * 256 + 128) == (7, 4)


def test_issue_rule():
    # P = T: one vector per cycle from s + 1
    s = 100
    t0s = [(s + LEAD) * T16 + v * T16 for v in range(6)]
    assert [issue_cycle(t0) for t0 in t0s] == [s + 1 + v for v in range(6)]
    # P = 1.1 T: i + LEAD - 1 <= t0 < i + LEAD at every issue
    period = 0x1199A
    for v in range(40):
        t0 = (s + LEAD) * T16 + v * period
        cycle = issue_cycle(t0)
        assert (cycle + LEAD - 1) * T16 <= t0 < (cycle + LEAD) * T16


def test_results_rule():
    assert result_cycle(10, -100) == 13
    assert result_cycle(10, 20) == 21
    assert result_cycle(30, 20) == 33


# ----------------------------------------------------------------------------
# Queue checks
# ----------------------------------------------------------------------------
def test_queue():
    queue = EventQueue()
    assert queue.check(10, 10) == CAUSE_PAST
    assert queue.check(10, 11) is None
    queue.take(10, 11)
    assert queue.check(11, 11) == CAUSE_PAST
    assert queue.check(11, 12) is None
    queue.take(11, 14)
    assert queue.check(12, 14) == CAUSE_ORDER
    queue.take(12, 15)
    queue.take(13, 16)
    assert len([f for f in queue.pending if f > 13]) == 3
    queue.take(13, 17)
    assert queue.check(13, 18) == CAUSE_FULL, "four still pending in cycle e + 1"
    assert queue.check(14, 18) is None, "the event of cycle 14 has fired by cycle 15"
    # modulo 2^20 comparison of fire cycles
    queue = EventQueue()
    queue.take(0, (1 << 20) - 2)
    assert queue.check((1 << 20) - 1, 1 << 20) is None
    assert queue.check(5, 6) == CAUSE_ORDER or (1 << 20) - 2 - 6 > (1 << 19)


def run_pattern(offsets, period, words, config=0, deskew=None, responder=None, end=800):
    apbs = timing_set(0, offsets, config)
    apbs.append(write(5, 0x400, period))
    for (pin, chan), value in (deskew or {}).items():
        apbs.append(write(5, 0x800 + 0x20 * pin + 4 * chan, value & 0x3FF))
    apbs += [write(5, 0x0C, 0xFF), write(5, 0x04, 1), write(600, 0x04, 2)]
    apbs += [read(end - 30, addr) for addr in (0x08, 0x10, 0x14, 0x18, 0x1C, 0x20)]
    case, log = scenario(apbs, [(0, word) for word in words], end)
    instance, out = simulate(case, log, responder)
    return case, log, instance, out


def test_lead_and_issue():
    # P = T: first issue s + 1, then every cycle; events t0 + offset
    _, log, instance, out = run_pattern([0, 0x40, 0, 0, 0, 0], 0x10000,
                                        [codes([D1] * 8)] * 5 + [codes([D0] * 8) | 1 << 30])
    s = start_cycle(log)
    assert [cycle for cycle, _, _ in instance.issued] == [s + 1 + v for v in range(6)]
    e1 = [(cycle, code, act) for cycle, pin, chan, code, act in out.ev if pin == 0 and chan == E1]
    assert e1 == [(s + 6 + v, 0x40, ACT_HIGH) for v in range(5)] + [(s + 11, 0x40, ACT_LOW)]

    # P = 1.1 T with deskew -0.3 T on E1: the earliest events still enter in time
    words = [codes([D1] * 8)] * 11 + [codes([D1] * 8) | 1 << 30]
    _, log, instance, out = run_pattern([0, 0, 0, 0, 0, 0], 0x1199A, words,
                                        deskew={(pin, E1): -77 for pin in range(8)})
    s = start_cycle(log)
    for number, (cycle, seq, t0) in enumerate(instance.issued):
        assert seq == number
        assert t0 == (s + LEAD) * T16 + number * 0x1199A
        assert (cycle + LEAD - 1) * T16 <= t0 < (cycle + LEAD) * T16
        fire, code = round_edge(t0 - 77 * 256)
        assert (fire, 0, E1, code, ACT_HIGH) in out.ev
        assert fire >= cycle + 4
    assert not any(item for item in out.res if item[1] >> 31), "no error result"


def test_order_error():
    # P = 1.5 T with offsets 1.4 T and 0: both events of one channel in one cycle
    apbs = timing_set(0, [0, 0x166, 0, 0, 0, 0]) + timing_set(1, [0, 0, 0, 0, 0, 0])
    apbs += [write(5, 0x400, 0x18000), write(5, 0x404, 0x10000)]
    apbs += [write(5, 0x04, 1), write(1000, 0x04, 2), read(1100, 0x14), read(1100, 0x18)]
    words = [codes([D1] * 8), codes([D0] * 8) | 1 << 24, codes([KEEP] * 8) | 1 << 24 | 1 << 30]
    case, log = scenario(apbs, [(0, word) for word in words], 1200)
    instance, out = simulate(case, log)
    s = start_cycle(log)
    data = reads(log, out)
    info = data[(0x14, next(i.cycle for i in log.apb if i.addr == 0x14))]
    assert info == 2 | CAUSE_ORDER << 4 | 0 << 8 | E1 << 12, hex(info)
    assert data[(0x18, next(i.cycle for i in log.apb if i.addr == 0x18))] == 1
    entry = s + 2 + 3
    a = entry + 1
    assert all(cycle <= a for cycle, *_ in out.ev if cycle != a + 1)
    offs = [(pin, chan, code, act) for cycle, pin, chan, code, act in out.ev if cycle == a + 1]
    assert offs == [(pin, E3, 0, ACT_OFF) for pin in range(8)]
    assert out.res == [(a + 1, 1 << 31, 1)]


def test_underrun_and_drain():
    apbs = [write(5, 0x04, 1), write(5, 0x04, 2)]
    apbs += [read(40 + k, 0x08) for k in range(14)] + [read(60, 0x14), read(60, 0x18)]
    case, log = scenario(apbs, [], 120)
    instance, out = simulate(case, log)
    s = start_cycle(log)
    a = s + 2
    assert out.res == [(a + 1, 1 << 31, 1)]
    assert [(c, p) for c, p, *_ in out.ev] == [(a + 1, pin) for pin in range(8)]
    states = {item.cycle: expect.rdata & 7 for item, expect in zip(log.apb, out.apb)
              if not item.write and item.addr == 0x08}
    for cycle, state in states.items():
        if cycle <= a:
            assert state == 2, (cycle, state)
        elif cycle <= a + 8:
            assert state == 3, (cycle, state)
        else:
            assert state == 0, (cycle, state)
    data = reads(log, out)
    assert data[(0x14, max(c for a_, c in data if a_ == 0x14))] == 1
    assert data[(0x18, max(c for a_, c in data if a_ == 0x18))] == 0


def test_result_cycles():
    # strobe at 0.5 T: the result leaves 11 cycles after the fire cycle
    def responder(pin, lane, cycle, code):
        return (1, 0, 0)
    words = [codes([CH] * 8), codes([KEEP] * 8), codes([CL] + [MASK] * 7) | 1 << 30]
    _, log, instance, out = run_pattern([0, 0, 0, 0, 0x80, 0], 0x10000, words,
                                        responder=responder)
    s = start_cycle(log)
    fire = s + 6
    assert out.res[0] == (fire + 11, 0xFF00, 0)
    assert out.res[1] == (fire + 12, 1 << 16, 0), "a vector without compares waits its turn"
    assert out.res[2] == (fire + 13, 2 << 16 | 1 << 8 | 1, 1)


def test_window_and_glitch():
    def responder(pin, lane, cycle, code):
        assert lane == 1
        return (1, 0, 1 if pin == 3 else 0)
    words = [codes([CH] * 8) | 1 << 30]
    _, log, _, out = run_pattern([0, 0, 0, 0, 0x40, 0x90], 0x10000, words, config=4,
                                 responder=responder)
    s = start_cycle(log)
    assert out.res == [(s + 6 + 11, 0xFF00 | 1 << 3, 1)]
    opens = [ev for ev in out.ev if ev[2] == C0]
    assert all(ev[4] == 1 for ev in opens)


def test_reset():
    # a reset in mid-run: outputs low at once, registers cleared, tables kept
    words = [codes([D1] * 8)] * 8 + [codes([D1] * 8) | 1 << 30]
    apbs = timing_set(0, [0, 0x40, 0, 0, 0, 0], pins=[0])
    apbs += timing_set(0, [0, 0, 0, 0, 0, 0], pins=range(1, 8))
    apbs += [write(5, 0x400, 0x30000), write(5, 0x0C, 0xFF), write(5, 0x04, 1),
             write(300, 0x04, 2), read(330, 0x1000 + 4), read(330, 0x08), read(330, 0x1C),
             read(330, 0x0C)]
    reset_at, release = 310, 320
    case, log = scenario(apbs, [(0, word) for word in words], 400,
                         rst=((0, 0), (RESET_RELEASE, 1), (reset_at, 0), (release, 1)))
    instance, out = simulate(case, log)
    assert instance.ready_from(RESET_RELEASE) == RESET_RELEASE + 3
    assert instance.ready_from(reset_at + 1) == release + 3
    first = log.apb[0]
    assert first.cycle == RESET_RELEASE + 3 + TIMING_WAIT, first.cycle
    assert all(cycle < reset_at for cycle, *_ in out.ev)
    assert all(cycle < reset_at for cycle, *_ in out.res)
    late = [(item.addr, expect.rdata) for item, expect in zip(log.apb, out.apb)
            if not item.write and item.cycle >= release + 3]
    assert late == [(0x1004, 0x40), (0x08, 0), (0x1C, 0), (0x0C, 0)], late
    assert out.fix == [(0, 0)]


def test_trigger():
    trig = 1 << 31
    last = 1 << 30
    keep = codes([KEEP] * 8)

    # P = 1.5 T: pulses in the cycle of the integer part of t0
    words = [keep | trig] * 5 + [keep | trig | last]
    _, log, instance, out = run_pattern([0] * 6, 0x18000, words)
    s = start_cycle(log)
    assert out.trig == [(s + cycle, "high") for cycle in (6, 7, 9, 10, 12, 13)], out.trig
    assert [cycle + LEAD - 1 for cycle, _, _ in instance.issued] == [c for c, _ in out.trig]

    # P = 2 T - 2^-16 T: t0 just below a cycle boundary, truncated and never rounded up
    words = [keep | trig, keep, keep | trig, keep | trig | last]
    _, log, _, out = run_pattern([0] * 6, 0x1FFFF, words)
    s = start_cycle(log)
    assert out.trig == [(s + 6, "high"), (s + 9, "high"), (s + 11, "high")], out.trig

    # ABORT at P = T: pulses up to the abort cycle a, none after it
    words = [keep | trig] * 40 + [keep | trig | last]
    apbs = timing_set(0, [0] * 6) + [write(5, 0x400, 0x10000), write(5, 0x04, 1),
                                    write(600, 0x04, 2), write(620, 0x04, 4)]
    case, log = scenario(apbs, [(0, word) for word in words], 800)
    instance, out = simulate(case, log)
    s = start_cycle(log)
    a = log.apb[-1].cycle + 1
    issued = [cycle for cycle, _, _ in instance.issued]
    assert issued == list(range(s + 1, a)), (s, a, issued)
    assert out.trig == [(cycle, "high") for cycle in range(s + LEAD, a + 1)], out.trig


# ----------------------------------------------------------------------------
# Calibration
# ----------------------------------------------------------------------------
def test_search():
    nominal, samples = 0x400, 64

    def run(edge, falling=False):
        search = Search(nominal, falling)
        while True:
            high = (search.time < edge) if falling else (search.time >= edge)
            outcome = search.decide(samples if high else 0, samples)
            if outcome is not None:
                return outcome

    assert run(nominal + 100) == ("found", nominal + 100)
    assert run(nominal - 511) == ("found", nominal - 511)
    assert run(nominal + 511) == ("found", nominal + 511)
    assert run(nominal - 512) == ("not_found",), "change seen at step 0"
    assert run(nominal + 512) == ("not_found",), "hi never moved"
    assert run(nominal - 37, falling=True) == ("found", nominal - 37)
    assert deskew_of(C0, nominal, nominal + 100) == 100
    assert deskew_of(E1, nominal, nominal + 100) == -100
    search = Search(nominal, False)
    assert search.sees_change(32, 64) and not search.sees_change(31, 64)
    search = Search(nominal, True)
    assert search.sees_change(32, 64) and not search.sees_change(33, 64)


def test_calibration():
    period, samples_code = 12, 0
    samples = 16 << samples_code
    truth = {pin: 10 * pin - 35 for pin in range(8)}       # compare skews in steps
    drive = {pin: 5 - 3 * pin for pin in range(8)}          # drive skews in steps
    apbs = [write(5, 0x30, period), write(5, 0x34, samples_code), write(5, 0x40, 1),
            write(5, 0x04, 8), write(5, 0x04, 2)]
    total = 6 * 11 * (samples + 2) * period
    end = 40 + total + 200
    apbs += [read(end - 150, 0x60 + 4 * pin) for pin in range(8)]
    apbs += [read(end - 150, 0x800 + 0x20 * pin + 4 * chan)
             for pin in range(8) for chan in range(6)]
    apbs += [read(end - 150, 0x10)]
    case, log = scenario(apbs, [], end)
    state = {}

    def responder(pin, lane, cycle, code):
        s = state["s"]
        phase = (cycle - s - 1) // (11 * (samples + 2) * period)
        relative = (cycle - (s + LEAD)) % period * 256 + code
        if phase < 2:
            high = relative >= 0x400 + truth[pin]
        else:
            edge = 0x600 + drive[pin] + truth[pin]
            high = relative >= edge if phase < 5 else relative < edge
        return (int(high), int(not high), 0)

    apb_start = next(item.cycle for item in log.apb if item.addr == 0x04 and item.wdata == 2)
    state["s"] = apb_start
    instance, out = simulate(case, log, responder)
    s = apb_start
    assert out.fix == [(0, 0), (s + 1, 1), (s + 1 + 2 * 11 * (samples + 2) * period, 2),
                       (s + 1 + total + 1, 0)]
    data = reads(log, out)
    for pin in range(8):
        status = data[(0x60 + 4 * pin, next(i.cycle for i in log.apb if i.addr == 0x60 + 4 * pin))]
        assert status == 0x555, hex(status)
        desk = {chan: data[(0x800 + 0x20 * pin + 4 * chan,
                            next(i.cycle for i in log.apb
                                 if i.addr == 0x800 + 0x20 * pin + 4 * chan))]
                for chan in range(6)}
        assert desk[C0] == truth[pin] & 0xFFFF_FFFF and desk[C0 + 1] == truth[pin] & 0xFFFF_FFFF
        for chan in range(4):
            assert desk[chan] == -drive[pin] & 0xFFFF_FFFF, (pin, chan, desk[chan], drive[pin])
    flags = data[(0x10, next(i.cycle for i in log.apb if i.addr == 0x10))]
    assert flags == 1 << 5, hex(flags)
    refs = [item for item in out.ref if item[0] < s + 40]
    assert refs[0] == (s + LEAD + 4, 0, ACT_HIGH) and refs[1] == (s + LEAD + 10, 0, ACT_LOW)
    assert [ev for ev in out.ev if ev[0] == s + 1] == [(s + 1, pin, E3, 0, ACT_OFF)
                                                      for pin in range(8)]


# ----------------------------------------------------------------------------
# Files and checker
# ----------------------------------------------------------------------------
def quiet_check(case_path, log_path):
    with contextlib.redirect_stdout(io.StringIO()):
        return check.main(["check.py", case_path, log_path])


def test_round_trip():
    def responder(pin, lane, cycle, code):
        return (0, 1, 0)
    words = [codes([D1, CL, CH, CM, MASK, KEEP, D0, 7])] * 3 + [codes([CL] * 8) | 3 << 30]
    case, log, _, out = run_pattern([0, 0x20, 0x40, 0x60, 0x80, 0xA0], 0x10000, words,
                                    responder=responder)
    with tempfile.TemporaryDirectory() as folder:
        case_path = os.path.join(folder, "round_trip.case")
        log_path = os.path.join(folder, "round_trip.log")
        write_case(case, case_path)
        lines = [f"rst 0 {c} {v}" for _, c, v in log.rst] + ["rst 1 0 0"]
        for item, expect in zip(log.apb, out.apb):
            lines.append(f"apb 0 {item.cycle} {'W' if item.write else 'R'} {item.addr:x} "
                         f"{item.wdata:x} {item.strb} {expect.rdata or 0:x} {expect.err}")
        lines += [f"take 0 {c} {w:x}" for c, w in out.take]
        lines += [f"ev 0 {c} {p} {ch} {k} {a}" for c, p, ch, k, a in out.ev]
        lines += [f"res 0 {c} {w:x} {last}" for c, w, last in out.res]
        lines += [f"trig 0 {c}" for c, _ in out.trig]
        lines += [f"fix 0 {c} {v}" for c, v in out.fix] + ["fix 1 0 0", "irq 1 0 0"]
        lines += [f"irq 0 {c} {v}" for c, v in out.irq]
        for c, p, ch, k, _ in out.ev:
            fs = c * check.PERIOD_FS + k * check.PERIOD_FS / 256 + check.MACRO_DELAY_FS
            lines.append(f"edge 0 {p} {ch} {round(fs)}")
        instance = Instance(0, case, log, responder)
        instance.run()
        for c, table in sorted(instance.returns.items()):
            for (p, l), (h, lo, g) in sorted(table.items()):
                if c <= case.cycles:
                    lines.append(f"ret 0 {c} {p} {l} {h} {lo} {g}")
        passing = lines + [f"end {case.cycles}"]
        with open(log_path, "w", encoding="ascii") as handle:
            handle.write("\n".join(passing) + "\n")
        assert parse_case(case_path).apb == case.apb
        assert quiet_check(case_path, log_path) == 0

        failing = [line for line in passing if not line.startswith("ev 0")]
        with open(log_path, "w", encoding="ascii") as handle:
            handle.write("\n".join(failing) + "\n")
        assert quiet_check(case_path, log_path) == 1

        assert len(out.trig) == 1
        for failing in ([line for line in passing if not line.startswith("trig 0")],
                        passing[:-1] + ["trig 0 20", passing[-1]]):
            with open(log_path, "w", encoding="ascii") as handle:
                handle.write("\n".join(failing) + "\n")
            assert quiet_check(case_path, log_path) == 1, "missing or extra trigger pulse"

        with open(log_path, "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")
        assert quiet_check(case_path, log_path) == 2, "no end line"
        with open(log_path, "w", encoding="ascii") as handle:
            handle.write("\n".join(lines + ["bogus 1 2", f"end {case.cycles}"]) + "\n")
        assert quiet_check(case_path, log_path) == 2, "unparsed line"


TESTS = [test_rounding, test_issue_rule, test_results_rule, test_queue, test_lead_and_issue,
         test_order_error, test_underrun_and_drain, test_result_cycles, test_window_and_glitch,
         test_reset, test_trigger, test_search, test_calibration, test_round_trip]


def main():
    failed = 0
    for test in TESTS:
        try:
            test()
            print(f"PASS {test.__name__}")
        except Exception as error:  # noqa: BLE001
            failed += 1
            print(f"FAIL {test.__name__}: {type(error).__name__} {error}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
