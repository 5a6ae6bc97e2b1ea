#!/usr/bin/env python3
import argparse
import json
import math
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pzl_truth as truth  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
CARRIERS = 8

# lock bounds, on the rms over 64 symbols of the true errors
LOCK_WINDOW = 64
TIMING_BOUND = 0.1
PHASE_BOUND_DEG = 10.0
LOCK_LIMIT = 8000
LOCK_HOLD = 1000
LOCK_FRACTION = 0.95

# fall of CLOCK after a slip, 2 L symbols at the reset CLOCK (carrier loop, lock detector)
CLOCK_DROP_LIMIT = 860

USED_BITS = {"bpsk": 1, "qpsk": 2, "8psk": 3, "16apsk": 4}
MOD_CODES = {"bpsk": 0, "qpsk": 1, "8psk": 2, "16apsk": 3}

SIGN_CHECK_ESN0 = 12.0
LLR_SKIP = 2000
LLR_MIN_SYMBOLS = 1000
SWITCH_SPLICE = 6000

ESN0_TOLERANCE_DB = 1.0
FREQ_TOLERANCE = 5e-4
NOISE_ESN0_MAX = 128
DEFAULT_ESN0 = 2560
ESTIMATE_SYMBOLS = 64

# the one line each known issue prints, named in dv/known_issues.txt
MISSED_LOCK_TARGET = "missed check: lock-time target, 95% locked within 8,000 symbols without false lock"
MISSED_SLIP_LOCK = "missed check: carrier lock does not follow the step within its limits"
MISSED_SWITCH = "missed check: switched carrier does not lock and reach the fresh 16-APSK symbol error rate"
MISSED_APSK_SIGNS = "missed check: 16-APSK LLR sign errors above the float receiver by more than three sigma"
MISSED_LIMIT_START = ("missed check: lock-time target from the frequency limit, 95% of 16-APSK trials locked within "
                      "8,000 symbols of the step without false lock")

# 16-APSK started at the frequency limit, FREQ in 2^-32 turn per symbol
FREQ_LIMIT = 1 << 27
LIMIT_OFFSET = 0.01
LEAD_ESN0_DB = 30.0
LEAD_SYMBOLS = 4500
STEP_SEARCH = (5000, 7000)
STEP_CHOICE = 1 << 19
STEP_HELD = 8
STEP_TRIES = 6
STEP_TOLERANCE = 1 << 20


class Runner:
    def __init__(self, args):
        self.build = os.path.abspath(args.build)
        self.tb = os.path.abspath(args.tb)
        self.probe = os.path.abspath(args.probe)
        self.stim = os.path.join(self.build, "stim")
        self.logs = os.path.join(self.build, "logs")
        os.makedirs(self.stim, exist_ok=True)
        os.makedirs(self.logs, exist_ok=True)
        self.failures = []
        self.missed = set()

    def fail(self, message, known=None):
        if known:
            self.missed.add(known)
            print("MISS " + message)
            return
        self.failures.append(message)
        print("FAIL " + message)

    def generate(self, case, name, seed=None, changes=None, defaults=None):
        with open(os.path.join(HERE, "cases", case + ".json")) as handle:
            spec = json.load(handle)
        spec["name"] = name
        spec.setdefault("carrier_defaults", {}).update(defaults or {})
        for key, value in (changes or {}).items():
            spec.setdefault("carriers", {}).setdefault(key, {}).update(value)
        for key, value in spec.pop("regs_extra", {}).items():
            spec.setdefault("regs", {})[key] = value
        path = os.path.join(self.stim, name + ".case.json")
        with open(path, "w") as handle:
            json.dump(spec, handle, indent=1)
        command = [sys.executable, os.path.join(REPO, "dv", "gen", "pzl_gen.py"), "--case", path,
                   "--carriers", str(CARRIERS), "--out", os.path.join(self.stim, "%s-n%d" % (name, CARRIERS))]
        if seed is not None:
            command += ["--seed", str(seed)]
        subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
        print("%s: case %s, seed %d" % (name, case, spec["seed"] if seed is None else seed))
        return truth.load_sidecar(os.path.join(self.stim, "%s-n%d.json" % (name, CARRIERS)))

    def simulate(self, test, name, extra=(), run=None):
        run = run or name
        log = os.path.join(self.logs, run + ".log")
        beats = os.path.join(self.logs, run + ".beats")
        command = [self.tb, "+TEST=" + test, "+SEED=1", "+SCENARIO=" + name, "+STIM_DIR=" + self.stim,
                   "+BEATS_FILE=" + beats, "+MAX_CYCLES=4000000",
                   "+verilator+coverage+file+" + os.path.join(self.logs, run + ".dat")] + list(extra)
        with open(log, "w") as handle:
            status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
        with open(log) as handle:
            text = handle.read()
        if status != 0 or "TEST PASSED" not in text:
            self.fail("%s: testbench run failed, see %s" % (run, log))
        return text, truth.read_beats(beats) if os.path.exists(beats) else {}

    def run_probe(self, name):
        base = os.path.join(self.stim, "%s-n%d" % (name, CARRIERS))
        out = os.path.join(self.logs, name + ".probe")
        subprocess.run([self.probe, "--carriers", str(CARRIERS), "--regs", base + ".regs", "--stream",
                        base + ".bin", "--out", out], check=True)
        return truth.load_probe(out)

    def compare_beats(self, name, probe, beats):
        """The probe runs the model, so its beats must equal the design's."""
        for carrier, rows in probe.items():
            design = [word for _, word in beats.get(carrier, [])]
            count = min(len(design), len(rows["beat"]))
            if count < 100:
                self.fail("%s carrier %d: %d design beats" % (name, carrier, len(design)))
                continue
            mismatch = np.nonzero(np.array(design[:count], dtype=np.uint64) != rows["beat"][:count])[0]
            if mismatch.size:
                self.fail("%s carrier %d: probe and design differ from symbol %d" % (name, carrier, mismatch[0]))


def field(beats, lsb, width):
    return ((np.asarray(beats, dtype=np.uint64) >> np.uint64(lsb)) & np.uint64((1 << width) - 1)).astype(np.int64)


def llr_fields(beats):
    values = np.stack([field(beats, 6 * b, 6) for b in range(4)], axis=1)
    return np.where(values >= 32, values - 64, values)


def symbols_in_stream(params, samples):
    """Largest symbol index whose pulse lies inside the stream."""
    info = params["truth"]
    last = info["time_of_sample0"] + (samples - 1) * info["symbols_per_sample"]
    return int(math.floor(last)) - 17


def rolling_rms(values, window):
    squares = np.concatenate([[0.0], np.cumsum(values * values)])
    out = np.full(values.shape, np.inf)
    if values.size >= window:
        out[window - 1:] = np.sqrt((squares[window:] - squares[:-window]) / window)
    return out


def lock_analysis(params, rows, samples, start=0):
    """Lock time in symbols after symbol start, false lock count, and the error traces."""
    timing, phase, index = truth.errors(params, rows)
    last = symbols_in_stream(params, samples)
    keep = (index <= last)
    timing, phase, index = timing[keep], phase[keep], index[keep]
    beats = rows["beat"][keep]
    locked = (field(beats, 30, 1) & field(beats, 31, 1)).astype(bool)
    timing_rms = rolling_rms(timing, LOCK_WINDOW)
    phase_rms = rolling_rms(phase * 360.0, LOCK_WINDOW)
    inside = (timing_rms <= TIMING_BOUND) & (phase_rms <= PHASE_BOUND_DEG)
    false_locks = int(np.count_nonzero(locked & ~inside & (np.arange(locked.size) >= LOCK_WINDOW)))
    first_symbol = int(np.searchsorted(index, start)) if index.size and start else 0
    end = min(locked.size, first_symbol + LOCK_LIMIT + LOCK_HOLD)
    lock_time = None
    if end - first_symbol >= LOCK_LIMIT + LOCK_HOLD:
        run = locked[first_symbol:end] & inside[first_symbol:end]
        bad = np.nonzero(~run)[0]
        candidate = 0 if bad.size == 0 else int(bad[-1]) + 1
        if candidate <= LOCK_LIMIT:
            lock_time = candidate
    return {"lock_time": lock_time, "false_locks": false_locks, "observed": end - first_symbol,
            "timing": timing, "phase": phase, "index": index, "locked": locked}


def lock_trials(runner, case, seeds, tag, regs=None, start=0, mu=None):
    results = []
    for seed in seeds:
        name = "%s_%s_%d" % (case, tag, seed)
        defaults = {}
        if mu is not None:
            name = "%s_%s_mu%s_%d" % (case, tag, "m1" if mu < 0 else mu, seed)
            defaults["mu"] = mu
        sidecar = runner.generate(case, name, seed, defaults=defaults)
        if regs:
            # global registers are appended to the scenario register file before the commit
            path = os.path.join(runner.stim, "%s-n%d.regs" % (name, CARRIERS))
            with open(path) as handle:
                lines = handle.read().splitlines()
            for address, value in regs:
                lines.insert(len(lines) - 1, "%04x %08x" % (address, value))
            with open(path, "w") as handle:
                handle.write("\n".join(lines) + "\n")
        _, beats = runner.simulate("carrier_stream", name)
        probe = runner.run_probe(name)
        runner.compare_beats(name, probe, beats)
        for carrier in range(CARRIERS):
            params = sidecar["carriers"][carrier]
            start_symbol = int(params["onset"]) if params.get("onset") is not None else start
            result = lock_analysis(params, probe[carrier], sidecar["samples_per_carrier"], start_symbol)
            result.update({"seed": seed, "carrier": carrier, "dft": params["dft"], "sps": params["sps"],
                           "mu": int(params["mu"]), "rolloff": float(params["rolloff"])})
            results.append(result)
    return results


def report_lock(runner, results, label, known=None):
    print("%s: %d trials" % (label, len(results)))
    print("seed carrier  mu roll-off     sps      dfT  lock time  false locks")
    for r in results:
        print("%4d %7d %3d %8.2f %7.3f %8.5f %10s %12d" % (
            r["seed"], r["carrier"], r["mu"], r["rolloff"], r["sps"], r["dft"],
            "-" if r["lock_time"] is None else r["lock_time"], r["false_locks"]))

    # the target holds for each detector mode on its own
    for mu in sorted({r["mu"] for r in results}, reverse=True):
        group = [r for r in results if r["mu"] == mu]
        locked = [r for r in group if r["lock_time"] is not None]
        false = sum(r["false_locks"] for r in group)
        fraction = len(locked) / len(group)
        times = sorted(r["lock_time"] for r in locked)
        needed = int(math.ceil(LOCK_FRACTION * len(group)))
        print("%s, mu = %d: %d of %d locked within %d symbols (%.1f%%), %d symbols with false lock" %
              (label, mu, len(locked), len(group), LOCK_LIMIT, 100 * fraction, false))
        if times:
            print("%s, mu = %d: lock time median %d, slowest %d, 95th percentile of all trials %s" %
                  (label, mu, times[len(times) // 2], times[-1],
                   times[needed - 1] if len(times) >= needed else "above limit"))
        if false:
            runner.fail("%s, mu = %d: %d symbols with both lock bits set outside the bounds" % (label, mu, false),
                        known)
        if len(locked) < needed:
            runner.fail("%s, mu = %d: %.1f%% of trials locked, target %.0f%%" %
                        (label, mu, 100 * fraction, 100 * LOCK_FRACTION), known)


# every register keeps its reset value, as the lock-time target states
def command_lock(runner, args):
    seeds = [int(s) for s in args.seeds.split(",")]
    if args.mu == "cycle":
        results = lock_trials(runner, "lock_qpsk", seeds, args.tag)
    else:
        results = []
        for mu in [int(m) for m in args.mu.split(",")]:
            results += lock_trials(runner, "lock_qpsk", seeds, args.tag, mu=mu)
    report_lock(runner, results, "lock, reset registers", MISSED_LOCK_TARGET)


def command_onset(runner, args):
    results = lock_trials(runner, "onset_qpsk", [11], args.tag)
    report_lock(runner, results, "noise then signal, reset registers")


def resolve(sent, received, modulation, ring):
    """Rotation of the constellation that best explains the received labels."""
    best = None
    for turn, table in enumerate(truth.rotation_tables(modulation, ring)):
        errors = int(np.count_nonzero(table[sent] != received))
        if best is None or errors < best[0]:
            best = (errors, turn, table)
    return best


def labels_for(params, index):
    info = params["truth"]
    labels = np.array(info["labels"], dtype=np.int64)
    return labels[index - info["first_symbol"]]


def command_slip(runner, args):
    name = "slip_8psk"
    sidecar = runner.generate("slip_8psk", name)
    _, beats = runner.simulate("carrier_stream", name)
    probe = runner.run_probe(name)
    runner.compare_beats(name, probe, beats)
    print("carrier  step dfT  step phase  drop at  relock at  rotation before/after  SEQ ok")
    for carrier in range(CARRIERS):
        params = sidecar["carriers"][carrier]
        seqs = np.array([s for s, _ in beats.get(carrier, [])])
        flags = np.array([(w >> 48) & 1 for _, w in beats.get(carrier, [])])
        seq_ok = seqs.size > 0 and np.all(np.diff(seqs) % 65536 == 1) and not flags.any() and seqs[0] == 0
        if not seq_ok:
            runner.fail("slip carrier %d: sequence numbers not consecutive" % carrier)
        result = lock_analysis(params, probe[carrier], sidecar["samples_per_carrier"])
        index, locked = result["index"], result["locked"]
        clock = field(probe[carrier]["beat"][:index.size], 31, 1).astype(bool)
        step = int(params["step_time"])
        after = np.nonzero(index >= step)[0]
        before = np.nonzero((index >= step - 2000) & (index < step))[0]
        drop = relock = None
        if after.size:
            lost = np.nonzero(~clock[after[0]:])[0]
            if lost.size:
                drop = int(lost[0])
                back = np.nonzero(clock[after[0] + drop:])[0]
                if back.size:
                    relock = drop + int(back[0])
        if drop is None or drop > CLOCK_DROP_LIMIT:
            runner.fail("slip carrier %d: CLOCK did not drop within %d symbols of the step" %
                        (carrier, CLOCK_DROP_LIMIT), MISSED_SLIP_LOCK)
        if drop is not None and (relock is None or relock - drop > LOCK_LIMIT):
            runner.fail("slip carrier %d: CLOCK did not return within %d symbols" % (carrier, LOCK_LIMIT),
                        MISSED_SLIP_LOCK)
        received = truth.hard_labels(probe[carrier]["beat"][:index.size], "8psk")
        rotations = []
        for window in (before, np.nonzero(index >= index[-1] - 1500)[0]):
            sent = labels_for(params, index[window])
            errors, turn, _ = resolve(sent, received[window], "8psk", 0)
            rotations.append("%d (%.1e)" % (turn, errors / max(1, window.size)))
        # false locks between the step and the drop of CLOCK belong to the known slip check
        inside = ((rolling_rms(result["timing"], LOCK_WINDOW) <= TIMING_BOUND) &
                  (rolling_rms(result["phase"] * 360.0, LOCK_WINDOW) <= PHASE_BOUND_DEG))
        false_lock = locked & ~inside & (np.arange(locked.size) >= LOCK_WINDOW)
        in_step = np.zeros(locked.size, dtype=bool)
        if after.size and drop is not None:
            in_step[after[0]:after[0] + drop] = True
        if np.count_nonzero(false_lock & in_step):
            runner.fail("slip carrier %d: %d symbols locked outside the bounds after the step" %
                        (carrier, np.count_nonzero(false_lock & in_step)), MISSED_SLIP_LOCK)
        if np.count_nonzero(false_lock & ~in_step):
            runner.fail("slip carrier %d: %d symbols locked outside the bounds" %
                        (carrier, np.count_nonzero(false_lock & ~in_step)))
        print("%7d %9.4f %11.4f %8s %10s %22s %7s" % (carrier, params["step_dft"], params["step_phase"],
                                                   drop, relock, " / ".join(rotations), seq_ok))


def error_count(sent, received, modulation, ring):
    errors, turn, _ = resolve(sent, received, modulation, ring)
    return errors, turn


def command_switch(runner, args):
    target = 2
    changes = {str(target): {"modulation": "16apsk", "mu": 1}}
    plain = runner.generate("switch_apsk", "switch_qpsk")
    apsk = runner.generate("switch_apsk", "switch_apsk16", changes=changes)
    samples = plain["samples_per_carrier"]
    splice = SWITCH_SPLICE
    base_q = os.path.join(runner.stim, "switch_qpsk-n%d" % CARRIERS)
    base_a = os.path.join(runner.stim, "switch_apsk16-n%d" % CARRIERS)
    words_q = np.fromfile(base_q + ".bin", dtype=">u4").reshape(samples, CARRIERS)
    words_a = np.fromfile(base_a + ".bin", dtype=">u4").reshape(samples, CARRIERS)
    words = words_q.copy()
    words[splice:, target] = words_a[splice:, target]
    name = "switch"
    base = os.path.join(runner.stim, "%s-n%d" % (name, CARRIERS))
    words.reshape(-1).astype(">u4").tofile(base + ".bin")
    with open(base_q + ".regs") as source, open(base + ".regs", "w") as sink:
        sink.write(source.read())
    params_a = apsk["carriers"][target]
    ring_value = float(params_a["ring"])
    ring = int(round(ring_value * 256))

    # QPSK with mu = 0 becomes 16-APSK with mu = 1, the setting of the carrier started fresh
    cfg = 0x01 | (3 << 1)
    switch_at = splice * CARRIERS - 64
    _, beats = runner.simulate("carrier_switch", name,
                               ["+SWITCH_CARRIER=%d" % target, "+SWITCH_AT=%d" % switch_at,
                                "+SWITCH_CFG=%x" % cfg, "+SWITCH_RING=%x" % ring])
    entries = beats.get(target, [])
    restart = max([k for k in range(1, len(entries)) if entries[k][0] == 0] + [0])
    words_target = [w for _, w in entries[restart:]]
    mods = field(words_target, 28, 2)
    switched = np.nonzero(mods == 3)[0]
    if switched.size == 0:
        runner.fail("switch: no 16-APSK beat after the commit")
        return
    first = int(switched[0])
    if np.any(mods[first:] != 3) or np.any(mods[:first] != 1):
        runner.fail("switch: MOD is not QPSK before and 16-APSK after symbol %d" % first)

    # symbol times from the model probe, which plays the stream without the commit
    probe = runner.run_probe(name)
    rows = probe[target]
    design = np.array(words_target, dtype=np.uint64)
    if np.any(design[:first] != rows["beat"][:first]):
        runner.fail("switch: design beats of carrier %d before the switch differ from the model" % target)
    _, _, index = truth.errors(params_a, rows)
    llr = llr_fields(design)
    hard = field(design, 24, 4)
    last = symbols_in_stream(params_a, samples)

    # sign of every used llr against the hard decision, positive favours 0
    for b in range(4):
        bit = (hard >> b) & 1
        wrong = np.count_nonzero(((llr[first:, b] > 0) & (bit[first:] == 1)) | ((llr[first:, b] < 0) & (bit[first:] == 0)))
        if wrong:
            runner.fail("switch: %d LLR%d signs disagree with HARD" % (wrong, b))

    # symbol index of every switched beat, by the shift that explains the decisions best
    received = truth.hard_labels(design, "16apsk")
    best = None
    for shift in range(-3, 4):
        symbol_index = index[first] + np.arange(design.size - first) + shift
        count = int(np.count_nonzero(symbol_index <= last))
        tail = np.arange(max(0, count - 2000), count)
        sent = labels_for(params_a, symbol_index[tail])
        errors, turn, table = resolve(sent, received[first + tail], "16apsk", ring_value)
        if best is None or errors < best[0]:
            best = (errors, turn, table, symbol_index[:count])
    _, turn, table, symbol_index = best
    count = symbol_index.size

    # reported lock after the switch, both bits held to the end of the lock window
    print("switch: carrier %d, first 16-APSK symbol %d (symbol index %d), %d symbols observed after it" %
          (target, first, symbol_index[0], count))
    if count < LOCK_LIMIT + LOCK_HOLD:
        runner.fail("switch: %d symbols after the switch, %d needed" % (count, LOCK_LIMIT + LOCK_HOLD))
        return
    span = design[first:first + LOCK_LIMIT + LOCK_HOLD]
    locked = (field(span, 30, 1) & field(span, 31, 1)).astype(bool)
    unlocked = np.nonzero(~locked)[0]
    lock_time = 0 if unlocked.size == 0 else int(unlocked[-1]) + 1
    print("switch: both lock bits held from symbol %d after the switch to symbol %d, %d symbols unlocked" %
          (lock_time, LOCK_LIMIT + LOCK_HOLD, unlocked.size))
    if lock_time > LOCK_LIMIT:
        runner.fail("switch: carrier %d not locked within %d symbols of the switch" % (target, LOCK_LIMIT),
                    MISSED_SWITCH)
        lock_time = LOCK_LIMIT

    # the fresh carrier is the model on the 16-APSK stream, over the same symbols
    fresh_rows = runner.run_probe("switch_apsk16")[target]
    fresh_timing, fresh_phase, fresh_index = truth.errors(params_a, fresh_rows)
    fresh_inside = ((rolling_rms(fresh_timing, LOCK_WINDOW) <= TIMING_BOUND) &
                    (rolling_rms(fresh_phase * 360.0, LOCK_WINDOW) <= PHASE_BOUND_DEG))
    window = symbol_index[lock_time:]
    fresh_keep = np.nonzero(np.isin(fresh_index, window))[0]
    fresh_locked = field(fresh_rows["beat"][fresh_keep], 30, 1) & field(fresh_rows["beat"][fresh_keep], 31, 1)
    print("switch: fresh carrier reports lock for %d of the %d compared symbols" %
          (np.count_nonzero(fresh_locked), fresh_keep.size))
    if not np.all(fresh_inside[fresh_keep]):
        runner.fail("switch: fresh 16-APSK carrier outside the lock bounds for %d of the compared symbols" %
                    np.count_nonzero(~fresh_inside[fresh_keep]))
    switched_errors, switched_turn = error_count(labels_for(params_a, window), received[first + lock_time:first + count],
                                                 "16apsk", ring_value)
    fresh_errors, fresh_turn = error_count(labels_for(params_a, fresh_index[fresh_keep]),
                                           truth.hard_labels(fresh_rows["beat"][fresh_keep], "16apsk"),
                                           "16apsk", ring_value)
    switched_rate = switched_errors / window.size
    fresh_rate = fresh_errors / max(1, fresh_keep.size)
    sigma = math.sqrt(window.size * fresh_rate * (1.0 - fresh_rate)) / window.size
    print("switch: symbol error rate %.3e (%d of %d, rotation %d), fresh carrier %.3e (%d of %d, rotation %d), "
          "sigma %.2e" % (switched_rate, switched_errors, window.size, switched_turn, fresh_rate, fresh_errors,
                          fresh_keep.size, fresh_turn, sigma))
    if abs(switched_rate - fresh_rate) > 3 * sigma:
        runner.fail("switch: symbol error rate %.3e, fresh carrier %.3e, more than three sigma apart" %
                    (switched_rate, fresh_rate), MISSED_SWITCH)

    # bit errors while the held scale is in use, against the steady state
    steady = np.arange(lock_time, count)
    held = np.arange(48, ESTIMATE_SYMBOLS)
    bits_sent = truth.bits_of(table[labels_for(params_a, symbol_index)], 4)
    bits_seen = truth.bits_of(received[first:first + count], 4)
    print("bit  held errors/bits  steady errors/bits")
    for b in range(4):
        held_errors = int(np.count_nonzero(bits_sent[held, b] != bits_seen[held, b]))
        steady_errors = int(np.count_nonzero(bits_sent[steady, b] != bits_seen[steady, b]))
        rate = steady_errors / steady.size
        limit = held.size * rate + 3 * math.sqrt(held.size * rate) + 1
        print("b%d %9d/%d %14d/%d" % (b, held_errors, held.size, steady_errors, steady.size))
        if held_errors > limit:
            runner.fail("switch: b%d has %d errors in the held-scale symbols, %.1f expected at most" %
                        (b, held_errors, limit))


def parse_readback(text):
    rows = []
    for line in text.splitlines():
        if line.startswith("readback "):
            rows.append([int(v) for v in line.split()[1:]])
    return rows


def command_estimator(runner, args):
    name = "est_points"
    sidecar = runner.generate("est_points", name)
    points = [600, 40000, 120000]
    text, _ = runner.simulate("carrier_readback", name, ["+READ_AT=" + ",".join(str(p) for p in points)])
    rows = parse_readback(text)
    if len(rows) != len(points) * CARRIERS:
        runner.fail("estimator: %d readback rows" % len(rows))
        return
    print("cycle carrier  Es/N0 dB  ESN0 dB  dfT       FREQ      CSTATUS  symbols")
    for point, carrier, status, esn0, freq, gain, symbols in rows:
        params = sidecar["carriers"][carrier]
        signed = freq - (1 << 32) if freq >= 1 << 31 else freq
        measured = 10 * math.log10(esn0 / 256.0) if esn0 > 0 else float("-inf")
        print("%6d %7d %9s %8.2f %9.5f %9.5f %8x %8d" % (point, carrier, params["esn0_db"], measured,
                                                         params["dft"], signed / 2.0 ** 32, status, symbols))
        label = "estimator cycle %d carrier %d" % (point, carrier)
        if not status & 4:
            runner.fail(label + ": CSTATUS.ENABLED clear")
        if symbols < ESTIMATE_SYMBOLS or params["zero"]:
            if esn0 != DEFAULT_ESN0:
                runner.fail(label + ": ESN0 %d, the held default is %d" % (esn0, DEFAULT_ESN0))
            continue
        if params.get("onset") is not None:
            if esn0 >= NOISE_ESN0_MAX:
                runner.fail(label + ": ESN0 %d on a noise-only carrier" % esn0)
            continue
        if point != points[-1]:
            continue
        if abs(measured - float(params["esn0_db"])) > ESN0_TOLERANCE_DB:
            runner.fail(label + ": ESN0 %.2f dB, truth %.2f dB" % (measured, params["esn0_db"]))
        if abs(signed / 2.0 ** 32 - float(params["dft"])) > FREQ_TOLERANCE:
            runner.fail(label + ": FREQ %.5f, truth %.5f" % (signed / 2.0 ** 32, params["dft"]))
        if (status & 0xA) != 0x2:
            runner.fail(label + ": CSTATUS %x, carrier lock without acquisition expected" % status)


def llr_run(runner, case, per_carrier=True):
    """Checks every carrier of one run and returns the sign error counts per bit for pooling."""
    sidecar = runner.generate(case, case)
    _, beats = runner.simulate("carrier_stream", case)
    probe = runner.run_probe(case)
    runner.compare_beats(case, probe, beats)
    samples = sidecar["samples_per_carrier"]
    words = np.fromfile(os.path.join(runner.stim, "%s-n%d.bin" % (case, CARRIERS)),
                        dtype=">u4").reshape(samples, CARRIERS)
    pooled = {}
    print("carrier modulation  RING  mu Es/N0  bit  design  float  limit   bits  zero LLRs  median |LLR|  both signs")
    for carrier in range(CARRIERS):
        params = sidecar["carriers"][carrier]
        modulation = params["modulation"]
        ring_code = int(round(float(params["ring"]) * 256))
        rows = probe[carrier]
        timing, phase, index = truth.errors(params, rows)
        inside = ((rolling_rms(timing, LOCK_WINDOW) <= TIMING_BOUND) &
                  (rolling_rms(phase * 360.0, LOCK_WINDOW) <= PHASE_BOUND_DEG))
        outside = np.nonzero(~inside & (index <= symbols_in_stream(params, samples)))[0]
        settled = max(LLR_SKIP, 0 if outside.size == 0 else int(outside[-1]) + 1)
        keep = np.nonzero((index <= symbols_in_stream(params, samples)) & (np.arange(index.size) >= settled))[0]
        print("%s carrier %d: inside the lock bounds from symbol %d, %d symbols compared" %
              (case, carrier, settled, keep.size))
        if keep.size < LLR_MIN_SYMBOLS:
            runner.fail("llr carrier %d: %d symbols inside the lock bounds, %d needed" %
                        (carrier, keep.size, LLR_MIN_SYMBOLS), MISSED_APSK_SIGNS if modulation == "16apsk" else None)
            continue
        design = rows["beat"][keep]
        llr = llr_fields(design)
        hard = field(design, 24, 4)
        bits = USED_BITS[modulation]
        if np.any(field(design, 28, 2) != MOD_CODES[modulation]):
            runner.fail("llr carrier %d: MOD field wrong" % carrier)
        if np.any(llr[:, bits:] != 0) or np.any(hard >> bits):
            runner.fail("llr carrier %d: unused LLR or HARD bits set" % carrier)
        received = truth.hard_labels(design, modulation)
        sent = labels_for(params, index[keep])
        _, turn, table = resolve(sent, received, modulation, float(params["ring"]))
        sent_bits = truth.bits_of(table[sent], bits)
        reference = reference_sign_errors(params, words, carrier, index[keep], table)
        group = pooled.setdefault((modulation, ring_code, float(params["esn0_db"])), [[0, 0, 0] for _ in range(bits)])
        for b in range(bits):
            bit = (hard >> b) & 1
            if np.any((llr[:, b] > 0) & (bit == 1)) or np.any((llr[:, b] < 0) & (bit == 0)):
                runner.fail("llr carrier %d: LLR%d sign disagrees with HARD" % (carrier, b))

            # positive favours 0, and a zero LLR counts by its hard bit
            wrong = int(np.count_nonzero(((llr[:, b] < 0) & (sent_bits[:, b] == 0)) |
                                         ((llr[:, b] > 0) & (sent_bits[:, b] == 1)) |
                                         ((llr[:, b] == 0) & (bit != sent_bits[:, b]))))
            zeros = int(np.count_nonzero(llr[:, b] == 0))
            limit = three_sigma_limit(reference[b], keep.size)
            both = bool(np.any(llr[:, b] > 0) and np.any(llr[:, b] < 0))
            median = float(np.median(np.abs(llr[:, b])))
            print("%7d %10s 0x%03x %3d %5.1f  b%d %7d %6d %6.1f %6d %10d %13.1f %11s" % (
                carrier, modulation, ring_code, int(params["mu"]), params["esn0_db"], b, wrong, reference[b],
                limit, keep.size, zeros, median, both))
            if not both:
                runner.fail("llr carrier %d: LLR%d never takes both signs" % (carrier, b))
            if per_carrier and params["esn0_db"] >= SIGN_CHECK_ESN0 and wrong > limit:
                runner.fail("llr carrier %d: LLR%d sign wrong for %d of %d bits, float receiver %d, limit %.1f" %
                            (carrier, b, wrong, keep.size, reference[b], limit),
                            MISSED_APSK_SIGNS if modulation == "16apsk" else None)
            group[b][0] += wrong
            group[b][1] += reference[b]
            group[b][2] += keep.size

        # 2 SCALE (K / 2^14) A z / N is 8 Es/N0 for BPSK and 4 Es/N0 for QPSK at the points
        expected = (8.0 if modulation == "bpsk" else 4.0) * 10 ** (params["esn0_db"] / 10)
        if modulation in ("bpsk", "qpsk") and expected < 20:
            mean = float(np.mean(np.abs(llr[:, :bits])))
            if not 0.75 * expected <= mean <= 1.25 * expected:
                runner.fail("llr carrier %d: mean |LLR| %.1f, %.1f expected" % (carrier, mean, expected))
            print("        mean |LLR| %.1f, expected %.1f" % (mean, expected))
    return pooled


def command_llr(runner, args):
    llr_run(runner, "llr_all")

    # several 16-APSK carriers per ring ratio, so that the float receiver makes enough errors to compare
    pooled = llr_run(runner, "llr_apsk", per_carrier=False)
    print("modulation  RING Es/N0  bit  design  float  limit    bits")
    for (modulation, ring_code, esn0), counts in sorted(pooled.items()):
        for b, (wrong, reference, count) in enumerate(counts):
            limit = three_sigma_limit(reference, count)
            print("%10s 0x%03x %5.1f  b%d %7d %6d %6.1f %7d" % (modulation, ring_code, esn0, b, wrong, reference,
                                                              limit, count))
            if wrong > limit:
                runner.fail("llr 16-APSK RING 0x%03x: LLR%d sign wrong for %d of %d bits, float receiver %d, "
                            "limit %.1f" % (ring_code, b, wrong, count, reference, limit), MISSED_APSK_SIGNS)


def ideal_values(params, words, carrier, symbols):
    """Float receiver with the 41 float taps, exact symbol times and the true carrier phase."""
    sys.path.insert(0, os.path.join(REPO, "rtl", "gen"))
    import pzl_coef_gen
    column = words[:, carrier].astype(np.int64)
    i_part = ((column & 0xFFF) ^ 0x800) - 0x800
    q_part = (((column >> 12) & 0xFFF) ^ 0x800) - 0x800
    samples = i_part + 1j * q_part
    taps = pzl_coef_gen.rrc_taps(float(params["rolloff"]), float(params["sps"]))
    filtered = np.convolve(samples, taps)[:samples.size]
    info = params["truth"]
    position = (symbols - info["time_of_sample0"]) / info["symbols_per_sample"] + 20.0
    base = np.floor(position).astype(np.int64)
    frac = position - base
    half = 24
    window = np.kaiser(2 * half + 2, 9.0)
    value = np.zeros(symbols.size, dtype=np.complex128)
    for k in range(-half, half + 2):
        distance = k - frac
        weight = np.sinc(distance) * np.interp(distance, np.arange(-half, half + 2) - 0.5, window)
        value += weight * filtered[np.clip(base + k, 0, filtered.size - 1)]
    return value * np.exp(-2j * np.pi * truth.carrier_turns(params, symbols.astype(np.float64)))


def reference_ser(params, words, carrier, skip, last):
    symbols = np.arange(skip, last + 1)
    value = ideal_values(params, words, carrier, symbols)
    points = truth.constellation("8psk", 0)
    decided = np.argmin(np.abs(value[:, None] / np.abs(value[:, None]) - points[None, :]), axis=1)
    sent = labels_for(params, symbols)
    return int(np.count_nonzero(decided != sent)), symbols.size


def reference_sign_errors(params, words, carrier, symbols, table=None):
    """Wrong max-log LLR signs per bit of the float receiver, in the rotation given by table."""
    modulation = params["modulation"]
    bits = USED_BITS[modulation]
    points = truth.constellation(modulation, float(params["ring"]))
    sent = labels_for(params, symbols)
    value = ideal_values(params, words, carrier, symbols)

    # the amplitude is the least-squares fit to the known symbols, so the receiver has ideal gain
    reference = points[sent]
    value = value * np.sum(np.abs(reference) ** 2) / np.real(np.sum(value * np.conj(reference)))

    # a rotation of the design swaps bit positions, so the receiver's bits are counted in the same one
    if table is None:
        table = np.arange(points.size)
    label_bits = truth.bits_of(table[np.arange(points.size)], bits)
    sent_bits = truth.bits_of(table[sent], bits)
    distance = np.abs(value[:, None] - points[None, :]) ** 2
    wrong = []
    for b in range(bits):
        llr = distance[:, label_bits[:, b] == 1].min(axis=1) - distance[:, label_bits[:, b] == 0].min(axis=1)
        wrong.append(int(np.count_nonzero(((llr < 0) & (sent_bits[:, b] == 0)) | ((llr > 0) & (sent_bits[:, b] == 1)))))
    return wrong


def three_sigma_limit(reference_errors, count):
    # a float receiver without errors is taken as one, so that the limit never collapses to zero
    rate = max(reference_errors, 1) / count
    return reference_errors + 3.0 * math.sqrt(count * rate * (1.0 - rate))


def esn0_at(points, target):
    esn0 = np.array([p[0] for p in points])
    ser = np.array([p[1] for p in points])
    fit = np.polyfit(esn0, np.log10(ser), 1)
    roots = np.roots(fit - np.array([0, math.log10(target)]))
    roots = [r.real for r in roots if abs(r.imag) < 1e-9 and esn0.min() - 1 <= r.real <= esn0.max() + 1]
    return min(roots) if roots else float("nan")


def command_loss(runner, args):
    name = args.case or "loss_8psk"
    sidecar = runner.generate(name, name)
    _, beats = runner.simulate("carrier_stream", name)
    probe = runner.run_probe(name)
    runner.compare_beats(name, probe, beats)
    samples = sidecar["samples_per_carrier"]
    words = np.fromfile(os.path.join(runner.stim, "%s-n%d.bin" % (name, CARRIERS)), dtype=">u4").reshape(samples, CARRIERS)
    curves = {}
    print("carrier  sps  Es/N0  design SER (symbols)  reference SER")
    for carrier in range(CARRIERS):
        params = sidecar["carriers"][carrier]
        rows = probe[carrier]
        _, _, index = truth.errors(params, rows)
        last = symbols_in_stream(params, samples)
        keep = np.nonzero((index <= last) & (np.arange(index.size) >= 2000))[0]
        received = truth.hard_labels(rows["beat"][keep], "8psk")
        sent = labels_for(params, index[keep])
        errors, turn, _ = resolve(sent, received, "8psk", 0)
        # rotation resolved per block of 256 symbols as well, which hides cycle slips
        block_errors = 0
        slips = 0
        last_turn = turn
        for start in range(0, keep.size, 256):
            part = slice(start, start + 256)
            part_errors, part_turn, _ = resolve(sent[part], received[part], "8psk", 0)
            block_errors += part_errors
            slips += part_turn != last_turn
            last_turn = part_turn
        ref_errors, ref_count = reference_ser(params, words, carrier, int(index[keep[0]]), int(index[keep[-1]]))
        key = float(params["sps"])
        curves.setdefault(key, {"design": [], "reference": []})
        curves[key]["design"].append((float(params["esn0_db"]), errors / keep.size))
        curves[key]["reference"].append((float(params["esn0_db"]), ref_errors / ref_count))
        curves[key]["slips"] = curves[key].get("slips", 0) + slips
        curves[key].setdefault("blocks", []).append((float(params["esn0_db"]), block_errors / keep.size))
        print("%7d %4.1f %6.2f %10.2e (%d) %12.2e   per block %.2e, %d rotation changes" %
              (carrier, key, params["esn0_db"], errors / keep.size, keep.size, ref_errors / ref_count,
               block_errors / keep.size, slips))
    for key, curve in sorted(curves.items()):
        design = esn0_at(curve["design"], 1e-2)
        reference = esn0_at(curve["reference"], 1e-2)
        loss = design - reference
        print("8-PSK %.1f samples per symbol, rotation per block: loss %.2f dB" %
              (key, esn0_at(curve["blocks"], 1e-2) - reference))
        print("8-PSK roll-off 0.1, %.1f samples per symbol: SER 1e-2 at %.2f dB, reference %.2f dB, loss %.2f dB" %
              (key, design, reference, loss))
        if curve.get("slips"):
            runner.fail("8-PSK at %.1f samples per symbol: %d rotation changes, the fit includes cycle slips" %
                        (key, curve["slips"]))
        if not loss <= 0.3:
            runner.fail("8-PSK loss %.2f dB at %.1f samples per symbol, target 0.3 dB" % (loss, key))


def first_sample(params, symbol):
    info = params["truth"]
    return int(math.ceil((symbol - info["time_of_sample0"]) / info["symbols_per_sample"]))


def spliced_lead(runner, name, seed, changes):
    """The scenario at its own Es/N0 with the first LEAD_SYMBOLS symbols of every carrier at LEAD_ESN0_DB.

    Both streams draw the same labels, timing and carrier phase from the seed, so only the noise changes at
    the splice.
    """
    lead = runner.generate("dr22_apsk", name + "_lead", seed, changes=changes,
                           defaults={"esn0_db": LEAD_ESN0_DB})
    sidecar = runner.generate("dr22_apsk", name, seed, changes=changes)
    samples = sidecar["samples_per_carrier"]
    base = os.path.join(runner.stim, "%s-n%d" % (name, CARRIERS))
    words = np.fromfile(base + ".bin", dtype=">u4").reshape(samples, CARRIERS)
    lead_words = np.fromfile(os.path.join(runner.stim, "%s_lead-n%d.bin" % (name, CARRIERS)),
                             dtype=">u4").reshape(samples, CARRIERS)
    for carrier in range(CARRIERS):
        params = sidecar["carriers"][carrier]
        other = lead["carriers"][carrier]
        same = all(params["truth"][key] == other["truth"][key]
                   for key in ("labels", "symbols_per_sample", "time_of_sample0"))
        if not same or any(params[key] != other[key] for key in ("dft", "phase", "rms", "step_time", "step_dft")):
            runner.fail("%s carrier %d: lead-in and scenario differ in more than the noise" % (name, carrier))
        end = first_sample(params, LEAD_SYMBOLS)
        words[:end, carrier] = lead_words[:end, carrier]
    words.reshape(-1).astype(">u4").tofile(base + ".bin")
    return sidecar


def signed(values):
    values = np.asarray(values, dtype=np.float64)
    return np.where(values >= 2.0 ** 31, values - 2.0 ** 32, values)


def step_candidates(runner, name, sidecar, probe):
    """Per carrier, the symbols after which FREQ has sat at the limit for STEP_HELD symbols."""
    candidates = {}
    for carrier in range(CARRIERS):
        params = sidecar["carriers"][carrier]
        _, _, index = truth.errors(params, probe[carrier])
        near = np.abs(FREQ_LIMIT - np.abs(signed(probe[carrier]["freq"]))) <= STEP_CHOICE
        held = np.convolve(near.astype(np.int64), np.ones(STEP_HELD, dtype=np.int64))[:near.size] == STEP_HELD
        chosen = np.nonzero(held & (index >= STEP_SEARCH[0]) & (index <= STEP_SEARCH[1]))[0]
        candidates[carrier] = [int(index[k]) + 1 for k in chosen]
        if not candidates[carrier]:
            runner.fail("%s carrier %d: FREQ never held within %d of the limit for %d symbols between symbols "
                        "%d and %d" % (name, carrier, STEP_CHOICE, STEP_HELD, STEP_SEARCH[0], STEP_SEARCH[1]))
    return candidates


def freq_at(params, rows, step):
    _, _, index = truth.errors(params, rows)
    at = int(np.searchsorted(index, step))
    return float(signed(rows["freq"][at:at + 1])[0]) if at < index.size else float("nan"), at


def command_dr22(runner, args):
    results = []
    for seed in [int(s) for s in args.seeds.split(",")]:
        name = "dr22_%d" % seed
        search = spliced_lead(runner, name + "_search", seed, {})
        candidates = step_candidates(runner, name, search, runner.run_probe(name + "_search"))

        # the step disturbs the last symbols before it, so a carrier whose FREQ has left the limit at the
        # step in the model tries its next candidate
        steps = {carrier: values[0] for carrier, values in candidates.items() if values}
        for attempt in range(STEP_TRIES):
            changes = {}
            for carrier, step in steps.items():
                dft = float(search["carriers"][carrier]["dft"])
                changes[str(carrier)] = {"step_time": step, "step_dft": -math.copysign(LIMIT_OFFSET, dft) - dft}
            sidecar = spliced_lead(runner, name, seed, changes)
            probe = runner.run_probe(name)
            moved = []
            for carrier, step in sorted(steps.items()):
                freq, _ = freq_at(sidecar["carriers"][carrier], probe[carrier], step)
                later = [value for value in candidates[carrier] if value > step + STEP_HELD]
                if abs(FREQ_LIMIT - abs(freq)) > STEP_TOLERANCE and later and attempt + 1 < STEP_TRIES:
                    steps[carrier] = later[0]
                    moved.append(carrier)
            if not moved:
                break
            print("%s: carriers %s left the limit before the step, next candidates tried" %
                  (name, " ".join(str(c) for c in moved)))

        _, beats = runner.simulate("carrier_stream", name)
        runner.compare_beats(name, probe, beats)

        # register readback before the first step, compared with the model by the testbench
        if steps:
            read_at = CARRIERS * (min(first_sample(sidecar["carriers"][c], s) for c, s in steps.items()) - 64)
            text, _ = runner.simulate("carrier_readback", name, ["+READ_AT=%d" % read_at], run=name + "_read")
            rows = parse_readback(text)
            if len(rows) != CARRIERS:
                runner.fail("%s: %d readback rows at cycle %d" % (name, len(rows), read_at))
            for _, carrier, status, _, freq, _, _ in rows:
                print("%s carrier %d: FREQ %.6f and CSTATUS %x at cycle %d, before the step" %
                      (name, carrier, signed([freq])[0] / 2.0 ** 32, status, read_at))
                if (status & 0xA) != 0x8:
                    runner.fail("%s carrier %d: CSTATUS %x before the step, acquisition without lock expected" %
                                (name, carrier, status))

        for carrier, step in sorted(steps.items()):
            params = sidecar["carriers"][carrier]
            rows = probe[carrier]
            freq, at = freq_at(params, rows, step)
            dft = float(params["dft"]) + float(params["step_dft"])
            result = lock_analysis(params, rows, sidecar["samples_per_carrier"], step)
            lock = field(rows["beat"], 30, 1) & field(rows["beat"], 31, 1)
            reported = np.nonzero(lock[at:result["index"].size])[0]
            result.update({"seed": seed, "carrier": carrier, "step": step, "freq": freq, "dft": dft,
                           "error": 360.0 * (freq / 2.0 ** 32 - dft), "sps": float(params["sps"]),
                           "locked_before": int(np.count_nonzero(lock[:at])),
                           "first_lock": int(reported[0]) if reported.size else None,
                           "last_freq": float(signed(rows["freq"][result["index"].size - 1:result["index"].size])[0])})
            results.append(result)
            if not abs(FREQ_LIMIT - abs(freq)) <= STEP_TOLERANCE:
                runner.fail("%s carrier %d: FREQ %.6f at the step, not within %.6f of the limit" %
                            (name, carrier, freq / 2.0 ** 32, STEP_TOLERANCE / 2.0 ** 32))
            if result["observed"] < LOCK_LIMIT + LOCK_HOLD:
                runner.fail("%s carrier %d: %d symbols observed after the step, %d needed" %
                            (name, carrier, result["observed"], LOCK_LIMIT + LOCK_HOLD))

    print("16-APSK at %.1f dB from the frequency limit: %d trials" % (float(sidecar["carriers"][0]["esn0_db"]),
                                                                     len(results)))
    print("seed carrier     sps  step at  FREQ at step     dfT  error deg  locked before  first lock  lock time  "
          "false locks  FREQ at end  symbols after step")
    for r in results:
        print("%4d %7d %7.3f %8d %13.6f %7.4f %10.2f %14d %11s %10s %12d %12.6f %19d" % (
            r["seed"], r["carrier"], r["sps"], r["step"], r["freq"] / 2.0 ** 32, r["dft"], r["error"],
            r["locked_before"], "none" if r["first_lock"] is None else r["first_lock"],
            "no lock" if r["lock_time"] is None else r["lock_time"], r["false_locks"], r["last_freq"] / 2.0 ** 32,
            r["index"].size - int(np.searchsorted(r["index"], r["step"]))))
    locked = sorted(r["lock_time"] for r in results if r["lock_time"] is not None)
    false = sum(r["false_locks"] for r in results)
    needed = int(math.ceil(LOCK_FRACTION * len(results)))
    print("16-APSK from the frequency limit: %d of %d locked within %d symbols of the step, %d symbols with false "
          "lock" % (len(locked), len(results), LOCK_LIMIT, false))
    if locked:
        print("16-APSK from the frequency limit: lock time median %d, slowest %d" %
              (locked[len(locked) // 2], locked[-1]))
    if not results:
        runner.fail("dr22: no trial reached the step")
        return
    if false:
        runner.fail("dr22: %d symbols with both lock bits set outside the bounds" % false, MISSED_LIMIT_START)
    if len(locked) < needed:
        runner.fail("dr22: %d of %d trials locked, %d needed" % (len(locked), len(results), needed),
                    MISSED_LIMIT_START)


def main():
    parser = argparse.ArgumentParser(description="carrier-recovery and demapper targets")
    parser.add_argument("command", choices=["lock", "onset", "slip", "switch", "estimator", "llr", "loss", "dr22"])
    parser.add_argument("--build", required=True)
    parser.add_argument("--tb", required=True)
    parser.add_argument("--probe", required=True)
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--tag", default="run")
    parser.add_argument("--mu", default="cycle", help="comma-separated mu values, one pass each, or cycle")
    parser.add_argument("--case", help="scenario of the loss measurement, loss_8psk unless given")
    args = parser.parse_args()
    runner = Runner(args)
    globals()["command_" + args.command](runner, args)
    for line in sorted(runner.missed):
        print(line)
    if runner.failures:
        print("%s: %d failures" % (args.command, len(runner.failures)))
        return 1
    if runner.missed:
        return 1
    print("%s: passed" % args.command)
    return 0


if __name__ == "__main__":
    sys.exit(main())
