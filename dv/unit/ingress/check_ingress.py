#!/usr/bin/env python3
"""Checks a pzl_ingress unit-test log against a cycle model of the ingress."""

import sys
from collections import defaultdict, namedtuple

GAIN_ONE = 0x8000
GAIN_MAX = 0xFFFF
GAIN_W = 16
FRAC_W = 12
SHIFT_BASE = 20
SCNT_MOD = 256
SAMPLE_MIN = -2048
SAMPLE_MAX = 2047
REF_MASK = 0x1FFF
RATE_LSB = 16
RATE_MASK = 0xF
FREEZE_BIT = 20

# cycles after acceptance
EVENT_DELAY = 2
TOKEN_DELAY = 4
GAIN_DELAY = 7

Cycle = namedtuple(
    "Cycle",
    "t rst tvalid data tuser resync hold mark_valid mark_slot mark_target agc direct shadow "
    "tready valid slot first apply scnt out_i out_q gap_valid gap_slot slot_error aligned busy idle "
    "applied_valid applied_slot active gains")
HEX_FIELDS = {"data", "out_i", "out_q", "agc", "direct", "shadow", "active", "gains"}
SIGNED_FIELDS = {"out_i", "out_q"}

# every one of these must occur at least once
REQUIRED_COVER = [
    "tokens",
    "first tokens",
    "apply tokens",
    "marked disables",
    "marks in the cycle of their sample",
    "marks armed across a resync",
    "gap events",
    "gaps of disabled carriers",
    "slot errors of enabled carriers",
    "slot errors of disabled carriers",
    "resyncs",
    "resyncs during a stop",
    "resyncs while unaligned",
    "samples discarded in a stop",
    "held samples",
    "samples before tready",
    "direct applies in a stop",
    "direct applies while unaligned",
    "direct applies that cleared a mark",
    "direct applies keeping a carrier enabled",
    "direct disables",
    "direct enables, sample in u",
    "direct enables, sample in u + 1",
    "count wraps",
    "gain updates",
    "samples in the cycle of an AGC change",
    "gain clamps at 0",
    "gain clamps at 65535",
    "frozen gains",
    "first gaps storing 1.0",
    "saturated outputs",
    "resets with enabled carriers",
]


def scale(sample, gain):
    """Sample times the gain code, rounded half up and saturated to 12 bits."""
    exponent = gain >> FRAC_W
    mantissa = (1 << FRAC_W) + (gain & ((1 << FRAC_W) - 1))
    shift = SHIFT_BASE - exponent
    value = (sample * mantissa + (1 << (shift - 1))) >> shift
    return min(max(value, SAMPLE_MIN), SAMPLE_MAX)


def signed12(value):
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


def vector(values, width):
    result = 0
    for index, value in enumerate(values):
        result |= value << (index * width)
    return result


class IngressModel:
    def __init__(self, carriers):
        self.carriers = carriers
        self.cover = defaultdict(int)
        self.stimulus_errors = []
        self.previous_agc = None
        self.clear()

    def clear(self):
        n = self.carriers
        self.tready = 0
        self.aligned = 0
        self.resync_flag = 0
        self.counter = 0
        self.stop_left = 0
        self.enable = [0] * n
        self.started = [0] * n
        self.count = [0] * n
        self.armed = [0] * n
        self.target = [0] * n
        self.gain = [0] * n
        self.pending = None
        self.state_writes = defaultdict(list)
        self.gain_writes = defaultdict(list)
        self.events = defaultdict(dict)
        self.busy_until = [-1] * n
        self.arm_cycle = [None] * n
        self.direct_enable_cycle = [None] * n
        self.last_resync = None
        self.process = False
        self.slot = 0

    def step(self, cycle):
        """Expected outputs of one cycle, then the state at its end."""
        if not cycle.rst:
            if any(self.enable):
                self.cover["resets with enabled carriers"] += 1
            self.clear()
            return self.outputs(cycle)
        expected = self.outputs(cycle)
        if self.pending is not None:
            self.decide(cycle)
        self.handle_slot(cycle)
        self.end_of_cycle(cycle)
        return expected

    def outputs(self, cycle):
        accept = cycle.tvalid and self.tready
        idle = self.stop_left > 0 or (not self.aligned and not accept)
        return {
            "tready": self.tready,
            "aligned": self.aligned,
            "busy": int(bool(cycle.resync or self.resync_flag)),
            "idle": int(idle),
            "active": vector(self.enable, 1),
            "gains": list(self.gain),
            "events": self.events.pop(cycle.t, {}),
        }

    def handle_slot(self, cycle):
        t = cycle.t
        stopped = cycle.resync or self.stop_left > 0
        accept = cycle.tvalid and self.tready
        if self.aligned:
            process = not stopped
            slot = self.counter
        else:
            process = not stopped and not cycle.hold and accept
            slot = cycle.tuser
        self.process = process
        self.slot = slot
        if process and self.previous_agc is not None and cycle.agc != self.previous_agc:
            self.cover["samples in the cycle of an AGC change"] += 1
        self.previous_agc = cycle.agc

        if stopped and cycle.tvalid:
            self.cover["samples discarded in a stop"] += 1
        if not self.aligned and not stopped and cycle.hold and accept:
            self.cover["held samples"] += 1
        if cycle.tvalid and not self.tready:
            self.cover["samples before tready"] += 1
        if not process:
            return

        carrier = slot
        mismatch = cycle.tvalid and cycle.tuser != carrier
        if mismatch:
            self.events[t + EVENT_DELAY]["slot_error"] = 1
            if self.enable[carrier]:
                self.cover["slot errors of enabled carriers"] += 1
            else:
                self.cover["slot errors of disabled carriers"] += 1

        # the active enable is read in the cycle of acceptance
        if self.enable[carrier]:
            real = cycle.tvalid and not mismatch
            sample_i = signed12(cycle.data) if real else 0
            sample_q = signed12(cycle.data >> 12) if real else 0
            self.pending = (t, carrier, cycle.tvalid, real, sample_i, sample_q, cycle.agc)
            self.busy_until[carrier] = t + EVENT_DELAY
            if self.direct_enable_cycle[carrier] == t - 1:
                self.cover["direct enables, sample in u + 1"] += 1
        else:
            if not cycle.tvalid:
                self.cover["gaps of disabled carriers"] += 1
            if (cycle.direct >> carrier) & 1 and (cycle.shadow >> carrier) & 1:
                self.cover["direct enables, sample in u"] += 1

    def decide(self, cycle):
        """Second cycle of a sample: state read, apply decision, gain select."""
        accepted, carrier, tvalid, real, sample_i, sample_q, agc = self.pending
        self.pending = None
        started = self.started[carrier]
        count = self.count[carrier] if started else 0
        match = bool(self.armed[carrier]) and count == self.target[carrier]
        new_enable = (cycle.shadow >> carrier) & 1
        token = not match or new_enable

        if match:
            self.events[accepted + EVENT_DELAY]["applied"] = carrier
            self.state_writes[accepted + EVENT_DELAY].append(("load", carrier, new_enable))
            if self.arm_cycle[carrier] == accepted:
                self.cover["marks in the cycle of their sample"] += 1
            if self.last_resync is not None and self.arm_cycle[carrier] < self.last_resync < accepted:
                self.cover["marks armed across a resync"] += 1
            if not new_enable:
                self.cover["marked disables"] += 1

        if not token:
            return

        first = not started
        gain = GAIN_ONE if first else self.gain[carrier]
        out_i = scale(sample_i, gain)
        out_q = scale(sample_q, gain)
        self.events[accepted + TOKEN_DELAY]["token"] = (carrier, int(first), int(match), count, out_i, out_q)
        if not tvalid:
            self.events[accepted + EVENT_DELAY]["gap"] = carrier
            self.cover["gap events"] += 1

        frozen = (agc >> FREEZE_BIT) & 1
        if real and not frozen:
            level = abs(out_i) + abs(out_q)
            step = ((agc & REF_MASK) - level) >> ((agc >> RATE_LSB) & RATE_MASK)
            new_gain = min(max(gain + step, 0), GAIN_MAX)
            self.cover["gain updates"] += 1
            if gain + step < 0:
                self.cover["gain clamps at 0"] += 1
            if gain + step > GAIN_MAX:
                self.cover["gain clamps at 65535"] += 1
        else:
            new_gain = gain
            if real:
                self.cover["frozen gains"] += 1
            if first and not real:
                self.cover["first gaps storing 1.0"] += 1
        self.state_writes[accepted + EVENT_DELAY].append(("token", carrier, (count + 1) % SCNT_MOD))
        self.gain_writes[accepted + GAIN_DELAY].append((carrier, new_gain))

        self.cover["tokens"] += 1
        self.cover["first tokens"] += first
        self.cover["apply tokens"] += match
        self.cover["count wraps"] += count == SCNT_MOD - 1
        self.cover["saturated outputs"] += out_i in (SAMPLE_MIN, SAMPLE_MAX)
        self.cover["saturated outputs"] += out_q in (SAMPLE_MIN, SAMPLE_MAX)

    def end_of_cycle(self, cycle):
        t = cycle.t
        loaded = set()
        for kind, carrier, value in self.state_writes.pop(t, []):
            if kind == "token":
                self.started[carrier] = 1
                self.count[carrier] = value
            else:
                self.enable[carrier] = value
                self.armed[carrier] = 0
                if not value:
                    self.started[carrier] = 0
                loaded.add(carrier)
        for carrier, value in self.gain_writes.pop(t, []):
            self.gain[carrier] = value

        # the stimulus keeps to the contract of pzl_ctx and pzl_interp, which leaves these orders open
        if cycle.mark_valid:
            carrier = cycle.mark_slot
            if carrier in loaded:
                self.stimulus_errors.append("cycle %d carrier %d: mark in the cycle of a marked load" % (t, carrier))
            self.armed[carrier] = 1
            self.target[carrier] = cycle.mark_target
            self.arm_cycle[carrier] = t

        stopped = cycle.resync or self.stop_left > 0
        for carrier in range(self.carriers):
            if not (cycle.direct >> carrier) & 1:
                continue
            if self.busy_until[carrier] >= t:
                self.stimulus_errors.append("cycle %d carrier %d: direct apply with a sample in the ingress" % (t, carrier))
            if cycle.mark_valid and cycle.mark_slot == carrier:
                self.stimulus_errors.append("cycle %d carrier %d: direct apply in the cycle of a mark" % (t, carrier))
            new_enable = (cycle.shadow >> carrier) & 1
            if stopped:
                self.cover["direct applies in a stop"] += 1
            elif not self.aligned:
                self.cover["direct applies while unaligned"] += 1
            if self.armed[carrier]:
                self.cover["direct applies that cleared a mark"] += 1
            if self.enable[carrier] and new_enable:
                self.cover["direct applies keeping a carrier enabled"] += 1
            if self.enable[carrier] and not new_enable:
                self.cover["direct disables"] += 1
            if not self.enable[carrier] and new_enable:
                self.direct_enable_cycle[carrier] = t
            self.enable[carrier] = new_enable
            self.armed[carrier] = 0
            if not new_enable:
                self.started[carrier] = 0

        # slot counter and resync
        if cycle.resync:
            self.cover["resyncs"] += 1
            if self.stop_left > 0:
                self.cover["resyncs during a stop"] += 1
            elif not self.aligned:
                self.cover["resyncs while unaligned"] += 1
            self.aligned = 0
            self.resync_flag = 1
            self.stop_left = self.carriers - 1
            self.last_resync = t
        else:
            if self.stop_left > 0:
                self.stop_left -= 1
            if self.process and not self.aligned:
                self.aligned = 1
                self.resync_flag = 0
        if self.process:
            self.counter = (self.slot + 1) % self.carriers
        self.tready = 1


def parse(path):
    header = None
    cycles = []
    end = None
    with open(path) as log:
        for line in log:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "N":
                header = int(fields[1]), int(fields[3])
            elif fields[0] == "C":
                values = {}
                for name, text in zip(Cycle._fields, fields[1:]):
                    values[name] = int(text, 16) if name in HEX_FIELDS else int(text)
                for name in SIGNED_FIELDS:
                    values[name] = signed12(values[name])
                cycles.append(Cycle(**values))
            elif fields[0] == "E":
                end = int(fields[1])
    return header, cycles, end


def compare(cycle, expected, carriers, errors):
    t = cycle.t

    def report(carrier, signal, want, seen):
        where = "cycle %d" % t if carrier is None else "cycle %d carrier %d" % (t, carrier)
        errors.append("%s: %s expected %s, seen %s" % (where, signal, want, seen))

    status = (
        ("ing_tready", "tready", cycle.tready),
        ("ing_aligned", "aligned", cycle.aligned),
        ("ing_resync_busy", "busy", cycle.busy),
        ("ing_idle", "idle", cycle.idle),
    )
    for signal, name, seen in status:
        if expected[name] != seen:
            report(None, signal, expected[name], seen)
    if expected["active"] != cycle.active:
        for carrier in range(carriers):
            want = (expected["active"] >> carrier) & 1
            seen = (cycle.active >> carrier) & 1
            if want != seen:
                report(carrier, "ing_active_enable", want, seen)
    for carrier in range(carriers):
        seen = (cycle.gains >> (carrier * GAIN_W)) & GAIN_MAX
        if expected["gains"][carrier] != seen:
            report(carrier, "ing_agc_gain", "0x%04x" % expected["gains"][carrier], "0x%04x" % seen)

    events = expected["events"]
    token = events.get("token")
    if token is None:
        if cycle.valid:
            report(cycle.slot, "ing_valid", 0, 1)
    else:
        seen = (cycle.slot, cycle.first, cycle.apply, cycle.scnt, cycle.out_i, cycle.out_q)
        if not cycle.valid:
            report(token[0], "ing_valid", 1, 0)
        elif seen != token:
            report(token[0], "token (slot, first, apply, scnt, i, q)", token, seen)

    gap = events.get("gap")
    if (gap is not None) != bool(cycle.gap_valid):
        report(gap if gap is not None else cycle.gap_slot, "ing_gap_valid", int(gap is not None), cycle.gap_valid)
    elif gap is not None and gap != cycle.gap_slot:
        report(gap, "ing_gap_slot", gap, cycle.gap_slot)

    if events.get("slot_error", 0) != cycle.slot_error:
        report(None, "ing_slot_error", events.get("slot_error", 0), cycle.slot_error)

    applied = events.get("applied")
    if (applied is not None) != bool(cycle.applied_valid):
        where = applied if applied is not None else cycle.applied_slot
        report(where, "ing_applied_valid", int(applied is not None), cycle.applied_valid)
    elif applied is not None and applied != cycle.applied_slot:
        report(applied, "ing_applied_slot", applied, cycle.applied_slot)


def main(path):
    header, cycles, end = parse(path)
    if header is None or not cycles:
        print("FAIL: unit-ingress, %s holds no cycles" % path)
        return 1
    carriers, seed = header
    model = IngressModel(carriers)
    errors = []
    for cycle in cycles:
        expected = model.step(cycle)
        compare(cycle, expected, carriers, errors)

    if end is None or end != cycles[-1].t + 1:
        errors.append("log is incomplete")
    errors.extend(model.stimulus_errors)
    missing = [name for name in REQUIRED_COVER if model.cover[name] == 0]
    if missing:
        errors.append("stimulus too weak, never seen: " + ", ".join(missing))

    print("unit-ingress: %d carriers, seed %d, %d cycles" % (carriers, seed, len(cycles)))
    for name in REQUIRED_COVER:
        print("  %-44s %d" % (name, model.cover[name]))
    for line in errors[:25]:
        print("  " + line)
    if errors:
        print("FAIL: unit-ingress, %d carriers, seed %d, %d errors" % (carriers, seed, len(errors)))
        return 1
    print("PASS: unit-ingress, %d carriers, seed %d" % (carriers, seed))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else "ingress_unit.log"))
