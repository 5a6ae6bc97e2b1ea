#!/usr/bin/env python3

import sys
from collections import defaultdict

import numpy as np

ONE = 1 << 30
T_FIRST = 2 << 30
W_MAX = (1 << 32) - 1
LATENCY = 10
QUEUE_DEPTH = 4
MARK_LEAD = 16
# worst-case distance from the designed cubic, in LSB of Q1.15
TOLERANCE = 1.78
LOAD_KINDS = ("drain loads", "owed token loads", "marked loads")


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


def saturate16(value):
    return max(-32768, min(32767, value))


def passband_cubic(samples, mu):
    a, b, c, d = (float(x) for x in samples)
    c3 = 0.2153 * (d - a) + 0.6249 * (b - c)
    c2 = 0.6699 * a - 1.2663 * b + 0.6085 * c + 0.0240 * d
    c1 = (c - b) - c2 - c3
    value = ((c3 * mu + c2) * mu + c1) * mu + b
    return min(32767.0, max(-32768.0, value))


def farrow_fixed(samples, mu):
    a, b, c, d = samples
    m = min((mu + (1 << 12)) >> 13, (1 << 17) - 1)
    c3 = (56440 * (d - a) + 163814 * (b - c) + (1 << 16)) >> 17
    c2 = (175610 * a - 331953 * b + 159515 * c + 6291 * d + (1 << 16)) >> 17
    c1 = 2 * (c - b) - c2 - c3
    h2 = c2 + ((c3 * m + (1 << 16)) >> 17)
    h1 = c1 + ((h2 * m + (1 << 16)) >> 17)
    for value in (c3, c2, c1, h2, h1):
        assert -(1 << 18) <= value < (1 << 18), "farrow intermediate out of range"
    return saturate16(b + ((h1 * m + (1 << 17)) >> 18))


class Carrier:
    def __init__(self):
        self.time = T_FIRST
        self.ontime = True
        self.first = True
        self.corr = 0
        self.queue = []
        self.hist_i = [0, 0, 0]
        self.hist_q = [0, 0, 0]
        self.step = 0x80000000
        self.enable = False
        self.marked = False
        self.pending = False
        self.shadow_step = 0x80000000
        self.shadow_enable = False


def main():
    if len(sys.argv) != 2:
        print("usage: check_interp.py LOG")
        return 2
    events = defaultdict(list)
    header = None
    with open(sys.argv[1]) as log:
        for line in log:
            fields = line.split()
            if fields[0] == "N":
                header = [int(x) for x in fields[1:]]
                continue
            events[int(fields[1])].append((fields[0], [int(x) for x in fields[2:]]))
    if header is None or not events:
        print("FAIL: empty or truncated log")
        return 1

    carriers_total = header[0]
    mark_offset = MARK_LEAD // carriers_total + 1
    corr_lead = (48 + carriers_total - 1) // carriers_total
    if header[1:] != [LATENCY, mark_offset, corr_lead]:
        print("FAIL: header %s disagrees with the specification" % header)
        return 1

    last_cycle = max(events)
    carriers = [Carrier() for _ in range(carriers_total)]
    owed_since = {}
    load_lag = 2 * carriers_total
    expected = defaultdict(list)
    errors = []
    stats = defaultdict(int)
    max_error = 0.0

    def error(message):
        if len(errors) < 20:
            print("ERROR", message)
        errors.append(message)

    for cycle in sorted(events):
        cycle_events = events[cycle]

        # pending and shadows as seen in this cycle
        for kind, values in cycle_events:
            if kind == "P":
                state = carriers[values[0]]
                state.shadow_step, state.shadow_enable = values[1], bool(values[2])
                state.pending = True
            elif kind == "D":
                state = carriers[values[0]]
                state.shadow_step, state.shadow_enable = values[1], bool(values[2])
            elif kind == "Q":
                state = carriers[values[0]]
                state.pending = False
                state.marked = False

        # tokens at the input
        for kind, values in cycle_events:
            if kind != "T":
                continue
            slot, scnt, first, pending, sample_i, sample_q = values
            state = carriers[slot]
            stats["tokens"] += 1
            if pending != int(state.pending):
                error("cycle %d: logged pending %d differs from the commit log" % (cycle, pending))
            if first:
                stats["first tokens"] += 1
                state.time = T_FIRST
                state.ontime = True
                state.first = True
                state.corr = 0
                state.queue = []
                state.hist_i = [0, 0, 0]
                state.hist_q = [0, 0, 0]

            strobe = state.enable and state.time < ONE
            mu = state.time % ONE
            ontime = strobe and state.ontime
            first_strobe = strobe and state.first
            mark = ontime and state.pending and not state.marked
            if mark:
                state.marked = True
                state.step = state.shadow_step
                state.enable = state.shadow_enable
                expected[cycle].append(("K", [slot, (scnt + mark_offset) % 256]))
                expected[cycle].append(("A", [slot]))
                stats["marks"] += 1
                if not state.enable:
                    stats["disables"] += 1

            if state.queue and state.queue[0][1] == scnt:
                state.corr, _, arrival = state.queue.pop(0)
                stats["corrections used"] += 1
                slack = cycle - arrival
                if "min slack" not in stats or slack < stats["min slack"]:
                    stats["min slack"] = slack
            width = min(max(state.step + signed32(state.corr), ONE), W_MAX)
            if width in (ONE, W_MAX):
                stats["clamped"] += 1
            if state.time < ONE:
                state.time = state.time + width - ONE
            else:
                state.time = state.time - ONE
            if strobe:
                state.ontime = not state.ontime
                state.first = False
            if not 0 <= state.time < (1 << 32):
                error("cycle %d: T out of range" % cycle)

            if strobe:
                window_i = state.hist_i + [sample_i]
                window_q = state.hist_q + [sample_q]
                expected[cycle + 1].append(("U", [slot, scnt, mu]))
                expected[cycle + LATENCY].append(
                    ("O", [slot, scnt, int(ontime), int(first_strobe), int(mark)],
                     window_i, window_q, mu))
                stats["strobes"] += 1
            state.hist_i = state.hist_i[1:] + [sample_i]
            state.hist_q = state.hist_q[1:] + [sample_q]

        # active-array writes: an owed row by a token or an empty cycle, or a marked token
        token_slots = [values[0] for kind, values in cycle_events if kind == "T"]
        mark_slots = [values[0] for kind, values, *_ in expected[cycle] if kind == "A"]
        loads = [values for kind, values in cycle_events if kind == "L"]
        if len(loads) > 1:
            error("cycle %d: %d active-array writes" % (cycle, len(loads)))
        for slot, load_kind in loads:
            stats[LOAD_KINDS[load_kind]] += 1
            if load_kind == 2 and slot not in mark_slots:
                error("cycle %d: marked load of carrier %d without a mark" % (cycle, slot))
            if load_kind != 2 and slot not in owed_since:
                error("cycle %d: owed load of carrier %d that owes nothing" % (cycle, slot))
            if load_kind == 1 and slot not in token_slots:
                error("cycle %d: token load of carrier %d without its token" % (cycle, slot))
            if load_kind == 0 and token_slots:
                error("cycle %d: empty-cycle load beside a token" % cycle)
            if load_kind != 2:
                owed_since.pop(slot, None)
        for slot in token_slots:
            if slot in owed_since and [slot, 1] not in loads:
                error("cycle %d: token of carrier %d did not load its owed row" % (cycle, slot))
        for slot, since in list(owed_since.items()):
            if cycle > since + load_lag:
                error("cycle %d: carrier %d still owes the direct apply of cycle %d" % (cycle, slot, since))
                owed_since.pop(slot)

        # direct apply takes effect at the end of the cycle, and the row is owed from then
        for kind, values in cycle_events:
            if kind == "D":
                state = carriers[values[0]]
                state.step = state.shadow_step
                state.enable = state.shadow_enable
                owed_since[values[0]] = cycle

        # corrections are usable from the next cycle
        for kind, values in cycle_events:
            if kind == "C":
                slot, value, target = values
                state = carriers[slot]
                if len(state.queue) >= QUEUE_DEPTH:
                    error("cycle %d: correction queue overflow in the stimulus" % cycle)
                state.queue.append((value, target, cycle))
                stats["corrections"] += 1

    # compare what the design produced
    for cycle in range(min(events), last_cycle + 1):
        want = expected.get(cycle, [])
        got = [(kind, values) for kind, values in events.get(cycle, []) if kind in "OUKA"]
        for kind in "UKA":
            want_kind = [values for k, values, *_ in want if k == kind]
            got_kind = [values for k, values in got if k == kind]
            if want_kind != got_kind:
                error("cycle %d: %s expected %s, design %s" % (cycle, kind, want_kind, got_kind))
        want_out = [entry for entry in want if entry[0] == "O"]
        got_out = [values for kind, values in got if kind == "O"]
        if len(want_out) != len(got_out):
            error("cycle %d: %d interpolants expected, design gave %d" % (cycle, len(want_out), len(got_out)))
            continue
        for entry, values in zip(want_out, got_out):
            _, fields, window_i, window_q, mu = entry
            if values[:5] != fields:
                error("cycle %d: strobe fields expected %s, design %s" % (cycle, fields, values[:5]))
            for rail, window, value in (("i", window_i, values[5]), ("q", window_q, values[6])):
                ideal = passband_cubic(window, mu / ONE)
                distance = abs(value - ideal)
                max_error = max(max_error, distance)
                if distance > TOLERANCE:
                    error("cycle %d: %s rail %d, ideal %.3f, mu %d, window %s"
                          % (cycle, rail, value, ideal, mu, window))
                exact = farrow_fixed(window, mu)
                if value != exact:
                    error("cycle %d: %s rail %d, fixed-point model %d" % (cycle, rail, value, exact))
            stats["interpolants checked"] += 1

    for name in sorted(stats):
        print("%-22s %d" % (name, stats[name]))
    print("%-22s %.3f LSB (tolerance %.2f)" % ("max error", max_error, TOLERANCE))
    if stats["interpolants checked"] == 0 or stats["corrections used"] == 0 or stats["marks"] == 0:
        error("stimulus did not exercise interpolants, corrections and marks")
    if any(stats[name] == 0 for name in LOAD_KINDS):
        error("stimulus did not exercise every kind of active-array write")
    if errors:
        print("FAIL: %d errors" % len(errors))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
