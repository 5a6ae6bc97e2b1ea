#!/usr/bin/env python3
import argparse
import json
import math
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(REPO, "rtl", "gen"))
import pzl_coef_gen  # noqa: E402
import pzl_truth as truth  # noqa: E402

CARRIERS = 8
MF_CENTRE = 20
# the lock-time limit, so that acquisition stays out of the measurement
SKIP = 8000
SLIP_BLOCK = 256
BOOT_BLOCK = 2048
BOOT_RUNS = 200
TARGET_SER = 1e-2
TARGET_LOSS_DB = 0.3

CARRIER_BASE = 0x100
CARRIER_STRIDE = 0x40
CARRIER_REGS = {"CFG": 0x00, "STEP": 0x04, "TLOOP": 0x08, "TPULL": 0x0C, "CLOOP": 0x10, "CACQ": 0x14}

# name, timing, phase of the model runs
RUNS = [
    ("interpolator", "truth", "truth"),
    ("timing loop", "loop", "truth"),
    ("carrier loop", "truth", "loop"),
    ("both loops", "loop", "loop"),
]
STEPS = ["float receiver", "matched filter"] + [name for name, _, _ in RUNS]


def generate(build, case, samples, seed):
    with open(os.path.join(HERE, "cases", case + ".json")) as handle:
        spec = json.load(handle)
    spec["name"] = case
    if samples:
        spec["samples"] = samples
    if seed is not None:
        spec["seed"] = seed
    path = os.path.join(build, case + ".case.json")
    with open(path, "w") as handle:
        json.dump(spec, handle, indent=1)
    base = os.path.join(build, "%s-n%d" % (case, CARRIERS))
    subprocess.run([sys.executable, os.path.join(REPO, "dv", "gen", "pzl_gen.py"), "--case", path,
                    "--carriers", str(CARRIERS), "--out", base], check=True, stdout=subprocess.DEVNULL)
    with open(base + ".json") as handle:
        return base, json.load(handle)


def override_registers(base, sidecar, settings):
    """Registers named in settings replace the scenario's, on every carrier or on those of one ratio."""
    lines = []
    with open(base + ".regs") as handle:
        for line in handle:
            address, data = (int(word, 16) for word in line.split())
            relative = address - CARRIER_BASE
            if 0 <= relative < CARRIERS * CARRIER_STRIDE:
                sps = float(sidecar["carriers"][relative // CARRIER_STRIDE]["sps"])
                for name, ratio, value in settings:
                    if CARRIER_REGS[name] == relative % CARRIER_STRIDE and ratio in (None, sps):
                        data = value
            lines.append("%04x %08x" % (address, data))
    path = base + ".steps.regs"
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def write_truth(base, sidecar):
    path = base + ".truth"
    with open(path, "w") as handle:
        for carrier, params in enumerate(sidecar["carriers"]):
            info = params["truth"]
            handle.write("%d %.17g %.17g %.17g %.17g\n" % (carrier, info["time_of_sample0"],
                                                          info["symbols_per_sample"], params["dft"],
                                                          params["phase"]))
    return path


def read_records(path):
    """Per carrier the arrays of truth.load_probe, from the binary records of the probe."""
    table = np.fromfile(path, dtype=np.int64).reshape(-1, 7)
    rows = {}
    for carrier in np.unique(table[:, 0]):
        part = table[table[:, 0] == carrier]
        rows[int(carrier)] = {"symbol": part[:, 1], "sample": part[:, 2].astype(np.float64),
                              "mu": part[:, 3].astype(np.float64), "phase": part[:, 4].astype(np.float64),
                              "freq": part[:, 5].astype(np.float64), "beat": part[:, 6].view(np.uint64)}
    return rows


def read_filtered(path):
    rows = []
    with open(path, "rb") as handle:
        for _ in range(CARRIERS):
            count = int(np.fromfile(handle, dtype=np.int64, count=1)[0])
            pairs = np.fromfile(handle, dtype=np.int16, count=2 * count).astype(np.float64)
            rows.append(pairs[0::2] + 1j * pairs[1::2])
    return rows


def interpolate(signal, position):
    """Windowed sinc at fractional indices, far from the band edge of any ratio used here."""
    half = 24
    base = np.floor(position).astype(np.int64)
    frac = position - base
    window = np.kaiser(2 * half + 2, 9.0)
    value = np.zeros(position.size, dtype=np.complex128)
    for k in range(-half, half + 2):
        distance = k - frac
        weight = np.sinc(distance) * np.interp(distance, np.arange(-half, half + 2) - 0.5, window)
        value += weight * signal[np.clip(base + k, 0, signal.size - 1)]
    return value


def decide(params, value, symbols):
    value = value * np.exp(-2j * np.pi * truth.carrier_turns(params, symbols.astype(np.float64)))
    points = truth.constellation("8psk", 0)
    return np.argmin(np.abs(value[:, None] / np.abs(value[:, None]) - points[None, :]), axis=1)


def sent_labels(params, symbols):
    info = params["truth"]
    return np.array(info["labels"], dtype=np.int64)[symbols - info["first_symbol"]]


def ideal_errors(params, filtered, symbols):
    """Error per symbol of a filter output sampled at the exact symbol times and derotated exactly."""
    info = params["truth"]
    position = (symbols - info["time_of_sample0"]) / info["symbols_per_sample"] + MF_CENTRE
    return decide(params, interpolate(filtered, position), symbols) != sent_labels(params, symbols)


def resolve(sent, received):
    best = None
    for turn, table in enumerate(truth.rotation_tables("8psk", 0)):
        errors = int(np.count_nonzero(table[sent] != received))
        if best is None or errors < best[0]:
            best = (errors, turn, table)
    return best


def model_errors(params, rows, first, last):
    """Errors by symbol index over first..last with one rotation per carrier, and the slips seen."""
    _, _, index = truth.errors(params, rows)
    keep = np.nonzero((index >= first) & (index <= last))[0]
    index = index[keep]
    received = truth.hard_labels(rows["beat"][keep], "8psk")
    sent = sent_labels(params, index)
    _, turn, table = resolve(sent, received)
    wrong = table[sent] != received
    rotations = 0
    last_turn = turn
    for start in range(0, keep.size, SLIP_BLOCK):
        part = slice(start, start + SLIP_BLOCK)
        _, part_turn, _ = resolve(sent[part], received[part])
        rotations += part_turn != last_turn
        last_turn = part_turn
    timing_slips = int(np.count_nonzero(np.diff(index) != 1))
    errors = np.full(last - first + 1, -1, dtype=np.int8)
    errors[index - first] = wrong
    return errors, turn, rotations, timing_slips


def esn0_at(esn0, ser):
    """Es/N0 at the target rate from a straight line through log10(SER)."""
    fit = np.polyfit(esn0, np.log10(ser), 1)
    return (math.log10(TARGET_SER) - fit[1]) / fit[0]


def curve_points(blocks, picks):
    """SER of every step and carrier of one curve for one draw of the blocks."""
    return {step: [counts[step][pick].sum(axis=-1) / sizes[pick].sum(axis=-1)
                   for (counts, sizes), pick in zip(blocks, picks)] for step in STEPS}


def main():
    parser = argparse.ArgumentParser(description="8-PSK implementation loss in steps")
    parser.add_argument("--build", required=True)
    parser.add_argument("--probe", required=True)
    parser.add_argument("--case", default="loss_steps")
    parser.add_argument("--samples", type=int, default=0)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--skip", type=int, default=SKIP, help="first symbol measured")
    parser.add_argument("--set", action="append", default=[], metavar="REG[@SPS]=VALUE",
                        help="per-carrier register for every carrier or those of one ratio, as TLOOP@2.2=0x0FC3058F")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    settings = []
    for item in args.set:
        name, value = item.split("=")
        name, _, ratio = name.partition("@")
        if name not in CARRIER_REGS:
            parser.error("unknown register " + name)
        settings.append((name, float(ratio) if ratio else None, int(value, 0)))

    base, sidecar = generate(build, args.case, args.samples, args.seed)
    regs = override_registers(base, sidecar, settings)
    truth_path = write_truth(base, sidecar)
    samples = sidecar["samples_per_carrier"]
    words = np.fromfile(base + ".bin", dtype=">u4").reshape(samples, CARRIERS).astype(np.int64)

    probes = {}
    for name, timing, phase in RUNS:
        out = "%s.%s-%s.records" % (base, timing, phase)
        command = [os.path.abspath(args.probe), "--carriers", str(CARRIERS), "--regs", regs, "--stream",
                   base + ".bin", "--truth", truth_path, "--records", out, "--timing", timing, "--phase", phase]
        if name == "interpolator":
            command += ["--filtered", base + ".filtered"]
        subprocess.run(command, check=True)
        probes[name] = read_records(out)
    filtered = read_filtered(base + ".filtered")

    failures = []
    curves = {}
    print("carrier  sps  Es/N0  symbols  " + "  ".join("%14s" % step for step in STEPS))
    for carrier in range(CARRIERS):
        params = sidecar["carriers"][carrier]
        info = params["truth"]
        last_time = info["time_of_sample0"] + (samples - 1) * info["symbols_per_sample"]
        first = args.skip
        last = int(math.floor(last_time)) - 17
        symbols = np.arange(first, last + 1)

        column = words[:, carrier]
        raw = (((column & 0xFFF) ^ 0x800) - 0x800) + 1j * ((((column >> 12) & 0xFFF) ^ 0x800) - 0x800)
        taps = pzl_coef_gen.rrc_taps(float(params["rolloff"]), float(params["sps"]))
        errors = {"float receiver": ideal_errors(params, np.convolve(raw, taps)[:samples], symbols).astype(np.int8),
                  "matched filter": ideal_errors(params, filtered[carrier], symbols).astype(np.int8)}
        notes = {}
        for name, _, _ in RUNS:
            errors[name], turn, rotations, timing_slips = model_errors(params, probes[name][carrier], first, last)
            notes[name] = (turn, rotations, timing_slips)

        # a symbol missing under the timing loop is a timing slip, with true timing it is a fault
        for name, timing, _ in RUNS:
            missing = int(np.count_nonzero(errors[name] < 0))
            if timing == "truth" and missing:
                failures.append("carrier %d: %d symbols missing with true timing (%s)" % (carrier, missing, name))
        present = np.all(np.stack([errors[step] >= 0 for step in STEPS]), axis=0)
        count = int(np.count_nonzero(present))
        cells = []
        for step in STEPS:
            wrong = int(errors[step][present].sum())
            note = ""
            if step in notes:
                turn, rotations, timing_slips = notes[step]
                note = "/%d" % (rotations + timing_slips)
            cells.append("%10.3e%4s" % (wrong / count, note))
        print("%7d %4.1f %6.2f %8d  %s" % (carrier, params["sps"], params["esn0_db"], count, "  ".join(cells)))

        # block counts for the paired bootstrap
        blocks = count // BOOT_BLOCK
        used = np.nonzero(present)[0][:blocks * BOOT_BLOCK]
        counts = {step: errors[step][used].reshape(blocks, BOOT_BLOCK).sum(axis=1) for step in STEPS}
        curve = curves.setdefault(float(params["sps"]), {"esn0": [], "blocks": [], "slips": {}, "symbols": []})
        curve["esn0"].append(float(params["esn0_db"]))
        curve["blocks"].append((counts, np.full(blocks, BOOT_BLOCK)))
        curve["symbols"].append(blocks * BOOT_BLOCK)
        for name in notes:
            curve["slips"][name] = curve["slips"].get(name, 0) + notes[name][1] + notes[name][2]

    print("SER from symbol %d, /n after a model step is the number of rotation changes per %d-symbol block "
          "plus timing slips" % (args.skip, SLIP_BLOCK))
    rng = np.random.default_rng(1)
    for sps, curve in sorted(curves.items()):
        esn0 = np.array(curve["esn0"])
        whole = [np.arange(sizes.size) for _, sizes in curve["blocks"]]
        nominal = curve_points(curve["blocks"], whole)
        level = {step: esn0_at(esn0, nominal[step]) for step in STEPS}
        draws = {step: [] for step in STEPS}
        for _ in range(BOOT_RUNS):
            picks = [rng.integers(sizes.size, size=sizes.size) for _, sizes in curve["blocks"]]
            points = curve_points(curve["blocks"], picks)
            for step in STEPS:
                draws[step].append(esn0_at(esn0, points[step]))
        draws = {step: np.array(values) for step, values in draws.items()}
        loss = {step: draws[step] - draws["float receiver"] for step in STEPS}
        base_step = {"matched filter": "float receiver", "interpolator": "matched filter",
                     "timing loop": "interpolator", "carrier loop": "interpolator", "both loops": "interpolator"}
        print()
        print("8-PSK roll-off 0.1, %.1f samples per symbol, %s symbols per point, bootstrap over %d-symbol blocks" %
              (sps, "/".join(str(s) for s in curve["symbols"]), BOOT_BLOCK))
        print("%-16s %12s %14s %20s %8s" % ("step", "Es/N0 dB", "loss dB", "added dB", "slips"))
        for step in STEPS:
            total = level[step] - level["float receiver"]
            row = "%-16s %12.3f %7.3f +-%.3f" % (step, level[step], total, loss[step].std())
            if step in base_step:
                added = total - (level[base_step[step]] - level["float receiver"])
                spread = (loss[step] - loss[base_step[step]]).std()
                row += " %+9.3f +-%.3f (over %s)" % (added, spread, base_step[step])
            if step in curve["slips"]:
                row += " %8d" % curve["slips"][step]
            print(row)
        interaction = (level["both loops"] - level["timing loop"] - level["carrier loop"] + level["interpolator"])
        print("%-16s %34s %+9.3f" % ("loops together", "", interaction))
        design = level["both loops"] - level["float receiver"]
        if curve["slips"].get("both loops", 0):
            failures.append("%.1f samples per symbol: %d slips with both loops" % (sps, curve["slips"]["both loops"]))
        if not design <= TARGET_LOSS_DB:
            failures.append("%.1f samples per symbol: loss %.2f dB, target %.1f dB" % (sps, design, TARGET_LOSS_DB))

    for failure in failures:
        print("FAIL " + failure)
    print("loss steps: %s" % ("%d failures" % len(failures) if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
