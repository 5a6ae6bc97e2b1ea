#!/usr/bin/env python3
import argparse
import importlib.util
import json
import math
import os
import sys

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

IQ_MAX = 2047
IQ_MIN = -2048
PULSE_SPAN = 16
STEP_FRAC_BITS = 30
RING_FRAC_BITS = 8
NUM_SETS = 8

MODULATIONS = {"bpsk": 0, "qpsk": 1, "8psk": 2, "16apsk": 3}
MU_CODES = {1: 0, 0: 1, -1: 2}

REG_COMMIT = 0x00C
REG_AGC = 0x020
REG_LLR_SCALE = 0x024
REG_TLOCK = 0x028
REG_CLOCK = 0x02C
REG_RHO_MIN = 0x030
REG_EST = 0x034
CARRIER_BASE = 0x100
CARRIER_STRIDE = 0x40
CARRIER_REGS = {"CFG": 0x00, "STEP": 0x04, "TLOOP": 0x08, "TPULL": 0x0C,
                "CLOOP": 0x10, "CACQ": 0x14, "RING": 0x18}
GLOBAL_REGS = {"AGC": REG_AGC, "LLR_SCALE": REG_LLR_SCALE, "TLOCK": REG_TLOCK,
               "CLOCK": REG_CLOCK, "RHO_MIN": REG_RHO_MIN, "EST": REG_EST}
COEF_BASE = 0x1000
COEF_SET_STRIDE = 0x80

# reset coefficient table (roll-off, samples per symbol)
DEFAULT_SETS = [(0.05, 4.0), (0.10, 4.0), (0.20, 4.0), (0.35, 4.0),
                (0.05, 2.2), (0.10, 2.2), (0.20, 2.2), (0.35, 2.2)]

CARRIER_DEFAULTS = {
    "enable": True,
    "modulation": "qpsk",
    "mu": 1,
    "sps": 4.0,
    "rolloff": 0.35,
    "timing": {"uniform": [0.0, 1.0]},
    "drift_ppm": 0.0,
    "dft": 0.0,
    "phase": {"uniform": [0.0, 1.0]},
    "esn0_db": None,
    "rms": 512.0,
    "zero": False,
    "gap_prob": 0.0,
    "ring": 730 / 256,
    "regs": {},
    "onset": None,
    "step_time": None,
    "step_phase": 0.0,
    "step_dft": 0.0,
}


def read_defines(path):
    values = {}
    if not os.path.exists(path):
        return values
    with open(path) as handle:
        for line in handle:
            words = line.replace(";", " ").split()
            if len(words) >= 4 and words[0] == "localparam" and words[-2] == "=":
                literal = words[-1]
                if "'h" in literal:
                    values[words[-3]] = int(literal.split("'h")[1].replace("_", ""), 16)
    return values


def register_defaults():
    values = read_defines(os.path.join(REPO, "rtl", "include", "pzl_defs.vh"))
    values.update(read_defines(os.path.join(REPO, "rtl", "include", "pzl_unit_defaults.vh")))
    return values


def draw(spec, rng, index):
    if isinstance(spec, dict):
        if "uniform" in spec:
            low, high = spec["uniform"]
            return float(rng.uniform(low, high))
        if "choice" in spec:
            options = spec["choice"]
            return options[int(rng.integers(len(options)))]
        if "cycle" in spec:
            options = spec["cycle"]
            return options[index % len(options)]
        if "sign" in spec:
            low, high = spec["sign"]
            return float(rng.uniform(low, high)) * (1 if rng.integers(2) else -1)
    return spec


def carrier_params(case, index, seed):
    spec = dict(CARRIER_DEFAULTS)
    spec.update(case.get("carrier_defaults", {}))
    spec.update(case.get("carriers", {}).get(str(index), {}))
    seed = int(spec.pop("seed", seed))
    rng = np.random.default_rng([seed, index, 0])
    params = {"seed": seed}
    for key in sorted(spec):
        if key == "regs":
            params[key] = dict(spec[key])
        else:
            params[key] = draw(spec[key], rng, index)
    params["modulation"] = str(params["modulation"]).lower()
    params["mu"] = int(params["mu"])
    return params


def rrc(t, beta):
    t = np.asarray(t, dtype=np.float64)
    out = np.empty_like(t)
    at_zero = np.abs(t) < 1e-12
    if beta > 0:
        at_pole = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) < 1e-9
    else:
        at_pole = np.zeros_like(at_zero)
    rest = ~(at_zero | at_pole)
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / \
        (np.pi * x * (1 - (4 * beta * x) ** 2))
    out[at_zero] = 1 - beta + 4 * beta / np.pi
    if beta > 0:
        quarter = np.pi / (4 * beta)
        out[at_pole] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(quarter) +
                                            (1 - 2 / np.pi) * np.cos(quarter))
    return out


def constellation(modulation, ring):
    if modulation == "bpsk":
        return np.array([1.0, -1.0], dtype=np.complex128)
    if modulation == "qpsk":
        return np.exp(1j * np.pi / 4 * np.array([1, 7, 3, 5]))
    if modulation == "8psk":
        return np.exp(1j * np.pi / 4 * np.array([1, 0, 4, 5, 2, 7, 3, 6]))
    if modulation == "16apsk":
        inner = 1.0 / math.sqrt((4 + 12 * ring * ring) / 16.0)
        outer = ring * inner
        outer_angles = np.array([3, -3, 9, -9, 1, -1, 11, -11, 5, -5, 7, -7]) * np.pi / 12
        inner_angles = np.array([1, -1, 3, -3]) * np.pi / 4
        return np.concatenate([outer * np.exp(1j * outer_angles),
                               inner * np.exp(1j * inner_angles)])
    raise ValueError("unknown modulation " + modulation)


def carrier_samples(params, num_samples, seed, index):
    rng = np.random.default_rng([seed, index, 1])
    sps = float(params["sps"])
    rate = (1.0 + float(params["drift_ppm"]) * 1e-6) / sps
    offset = -float(params["timing"])
    times = np.arange(num_samples, dtype=np.float64) * rate + offset

    first_symbol = -PULSE_SPAN - 1
    last_symbol = int(math.floor(times[-1])) + PULSE_SPAN + 2
    points = constellation(params["modulation"], float(params["ring"]))
    labels = rng.integers(len(points), size=last_symbol - first_symbol + 1)
    symbols = points[labels]

    signal = np.zeros(num_samples, dtype=np.complex128)
    base = np.floor(times).astype(np.int64)
    for shift in range(-PULSE_SPAN, PULSE_SPAN + 2):
        k = base + shift
        distance = times - k
        weight = np.where(np.abs(distance) <= PULSE_SPAN,
                          rrc(distance, float(params["rolloff"])), 0.0)
        signal += weight * symbols[k - first_symbol]

    turns = float(params["dft"]) * times + float(params["phase"])
    if params.get("step_time") is not None:
        after = np.maximum(times - float(params["step_time"]), 0.0)
        turns += np.where(times >= float(params["step_time"]),
                          float(params["step_phase"]) + float(params["step_dft"]) * after, 0.0)
    signal *= np.exp(2j * np.pi * turns) * float(params["rms"])
    if params.get("onset") is not None:
        signal[times < float(params["onset"])] = 0.0

    if params["esn0_db"] is not None:
        esn0 = 10.0 ** (float(params["esn0_db"]) / 10.0)
        sigma = float(params["rms"]) * math.sqrt(sps / esn0 / 2.0)
        signal += sigma * (rng.standard_normal(num_samples) + 1j * rng.standard_normal(num_samples))

    i_part = np.clip(np.rint(signal.real), IQ_MIN, IQ_MAX).astype(np.int64)
    q_part = np.clip(np.rint(signal.imag), IQ_MIN, IQ_MAX).astype(np.int64)
    clipped = int(np.count_nonzero((np.abs(signal.real) > IQ_MAX) | (np.abs(signal.imag) > IQ_MAX)))

    valid = np.ones(num_samples, dtype=bool)
    if float(params["gap_prob"]) > 0:
        valid = rng.random(num_samples) >= float(params["gap_prob"])
    if params["zero"]:
        i_part[:] = 0
        q_part[:] = 0
    i_part[~valid] = 0
    q_part[~valid] = 0

    truth = {
        "first_symbol": first_symbol,
        "labels": labels.tolist(),
        "symbols_per_sample": rate,
        "time_of_sample0": offset,
        "clipped_samples": clipped,
        "gaps": int(np.count_nonzero(~valid)),
    }
    return valid, i_part, q_part, truth


def load_coef_generator():
    path = os.path.join(REPO, "rtl", "gen", "pzl_coef_gen.py")
    if not os.path.exists(path):
        return None
    spec = importlib.util.spec_from_file_location("pzl_coef_gen", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return getattr(module, "coefficient_set", None)


def fit_sets(pairs):
    groups = [[pair] for pair in sorted(set(pairs))]
    while len(groups) > NUM_SETS:
        best = None
        for a in range(len(groups)):
            for b in range(a + 1, len(groups)):
                roll_a = groups[a][0][0]
                roll_b = groups[b][0][0]
                sps_a = np.mean([p[1] for p in groups[a]])
                sps_b = np.mean([p[1] for p in groups[b]])
                cost = abs(sps_a - sps_b) + (10.0 if roll_a != roll_b else 0.0)
                if best is None or cost < best[0]:
                    best = (cost, a, b)
        _, a, b = best
        groups[a] = groups[a] + groups[b]
        del groups[b]
    sets = []
    for group in groups:
        rolloff = float(np.median([p[0] for p in group]))
        sps = float(np.median([p[1] for p in group]))
        sets.append((rolloff, sps))
    return sets


def nearest_set(sets, rolloff, sps):
    costs = [abs(s[1] - sps) + 10.0 * abs(s[0] - rolloff) for s in sets]
    return int(np.argmin(costs))


def hex32(value):
    return "0x%08X" % (value & 0xFFFFFFFF)


def build(case, num_carriers, seed):
    defaults = register_defaults()
    samples = case.get("samples", 4000)
    if isinstance(samples, dict):
        samples = samples.get(str(num_carriers), samples.get("default"))
    samples = int(samples)

    carriers = [carrier_params(case, c, seed) for c in range(num_carriers)]

    # coefficient sets
    coef_writes = []
    set_mode = case.get("sets", "default")
    sets = list(DEFAULT_SETS)
    coef_source = "reset table"
    if set_mode == "fit":
        generator = load_coef_generator()
        if generator is None:
            coef_source = "reset table, coefficient generator not available"
        else:
            wanted = [(float(p["rolloff"]), float(p["sps"])) for p in carriers if p["enable"]]
            sets = fit_sets(wanted) if wanted else list(DEFAULT_SETS)
            sets += DEFAULT_SETS[len(sets):]
            coef_source = "pzl_coef_gen"
            for number, (rolloff, sps) in enumerate(sets):
                taps = [int(v) for v in generator(rolloff, sps)]
                if len(taps) != 21:
                    raise ValueError("coefficient generator returned %d words" % len(taps))
                for word, tap in enumerate(taps):
                    coef_writes.append((COEF_BASE + COEF_SET_STRIDE * number + 4 * word, tap & 0xFFFF))

    # register writes
    writes = list(coef_writes)
    for name, value in case.get("regs", {}).items():
        writes.append((GLOBAL_REGS[name], int(str(value), 0)))
    commit_mask = 0
    for c, params in enumerate(carriers):
        params["set"] = nearest_set(sets, float(params["rolloff"]), float(params["sps"]))
        cfg = (1 if params["enable"] else 0) | (MODULATIONS[params["modulation"]] << 1) | \
            (MU_CODES[params["mu"]] << 3) | (params["set"] << 5)
        step = int(round(float(params["sps"]) / 2.0 * (1 << STEP_FRAC_BITS)))
        ring = int(round(float(params["ring"]) * (1 << RING_FRAC_BITS)))
        values = {
            "CFG": cfg,
            "STEP": step,
            "TLOOP": defaults.get("PZL_TLOOP_RESET", 0),
            "TPULL": defaults.get("PZL_TPULL_RESET", 0),
            "CLOOP": defaults.get("PZL_CLOOP_RESET", 0),
            "CACQ": defaults.get("PZL_CACQ_RESET", 0),
            "RING": ring,
        }
        for name, value in params["regs"].items():
            values[name] = int(str(value), 0)
        params["registers"] = {name: hex32(value) for name, value in values.items()}
        base = CARRIER_BASE + CARRIER_STRIDE * c
        names = ["STEP", "TLOOP", "TPULL", "CLOOP", "CACQ", "RING", "CFG"]
        # a RING write stalls the bus and matters only for 16-APSK
        if params["modulation"] != "16apsk" and "RING" not in params["regs"]:
            names.remove("RING")
            params["registers"].pop("RING")
        for name in names:
            writes.append((base + CARRIER_REGS[name], values[name]))
        commit_mask |= 1 << c
    writes.append((REG_COMMIT, commit_mask))

    # slot-ordered stream
    slot_bits = int(math.log2(num_carriers))
    words = np.zeros((samples, num_carriers), dtype=np.uint32)
    truths = []
    for c, params in enumerate(carriers):
        valid, i_part, q_part, truth = carrier_samples(params, samples, params["seed"], c)
        tdata = ((q_part & 0xFFF) << 12) | (i_part & 0xFFF)
        words[:, c] = (valid.astype(np.uint32) << 31) | (np.uint32(c) << 24) | tdata.astype(np.uint32)
        truths.append(truth)
    stream = words.reshape(-1)

    sidecar = {
        "case": case.get("name", ""),
        "seed": seed,
        "num_carriers": num_carriers,
        "slot_bits": slot_bits,
        "samples_per_carrier": samples,
        "cycles": int(stream.size),
        "coefficient_source": coef_source,
        "sets": [{"rolloff": r, "sps": s} for r, s in sets],
        "register_writes": [[hex32(a), hex32(d)] for a, d in writes],
        "carriers": [],
    }
    for c, params in enumerate(carriers):
        entry = {key: value for key, value in params.items() if key != "regs"}
        entry["truth"] = truths[c]
        sidecar["carriers"].append(entry)
    return stream, writes, sidecar


def main():
    parser = argparse.ArgumentParser(description="Pozzallo-DEMOD stimulus generator")
    parser.add_argument("--case", required=True, help="scenario file (JSON)")
    parser.add_argument("--carriers", type=int, required=True, choices=[8, 16, 32])
    parser.add_argument("--out", required=True, help="output path without extension")
    parser.add_argument("--seed", type=int, help="override the scenario seed")
    args = parser.parse_args()

    with open(args.case) as handle:
        case = json.load(handle)
    case.setdefault("name", os.path.splitext(os.path.basename(args.case))[0])
    seed = args.seed if args.seed is not None else int(case.get("seed", 1))

    stream, writes, sidecar = build(case, args.carriers, seed)

    # write under a private name and rename, so that parallel runs of one scenario are safe
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    partial = "%s.%d" % (args.out, os.getpid())
    with open(partial + ".regs", "w") as handle:
        for address, data in writes:
            handle.write("%04x %08x\n" % (address, data & 0xFFFFFFFF))
    with open(partial + ".json", "w") as handle:
        json.dump(sidecar, handle, indent=1)
    stream.astype(">u4").tofile(partial + ".bin")
    for extension in (".regs", ".json", ".bin"):
        os.replace(partial + extension, args.out + extension)
    print("%s: %d cycles, %d writes" % (args.out, stream.size, len(writes)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
