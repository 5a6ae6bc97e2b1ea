#!/usr/bin/env python3
import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import timing_model as tm  # noqa: E402

NUM_CARRIERS = 32
SPS = 4.0
ROLLOFF = 0.10
RMS = 512.0
BLT = 1e-3
AGC_FROZEN = 0x001702AC
REG_AGC = 0x020
REG_RHO_MIN = 0x030
RHO_MIN_RESET = 0x400

# S-curve points, mu and epsilon in symbols
SCURVE_EPSILON = [-0.4, -0.3, -0.2, -0.1, 0.0, 0.1, 0.2, 0.3, 0.4, 0.5]
SCURVE_POINTS = ([(1, e) for e in SCURVE_EPSILON] + [(0, e) for e in SCURVE_EPSILON]
                 + [(-1, e) for e in SCURVE_EPSILON] + [(0, -0.05), (0, 0.05)])
SCURVE_ESN0_DB = 7.0
SCURVE_SAMPLES = 17000
# KP_MANT 1, KP_SHIFT 9 and KI_MANT 0 make every correction equal to u
SCURVE_TLOOP = 0x00000901
SCURVE_REFERENCE_SYMBOLS = 100000
SCURVE_ALLOWANCE = 0.02
SCURVE_CROSSING_LIMIT = 0.01
SCURVE_SKIP_SYMBOLS = 50
SIGMA_LIMIT = 4.0

JITTER_POINTS = {"p1": 1, "0": 0, "m1": -1}
JITTER_ESN0_DB = [5, 10]
JITTER_SETTLE_SYMBOLS = 3000
JITTER_SYMBOLS = {"short": 6000, "long": 40000}
JITTER_LIMIT_DB = 1.0
END_MARGIN_SAMPLES = 120


def amplitude():
    taps = tm.mf_taps(tm.coefficient_words(ROLLOFF, SPS))
    return tm.ontime_amplitude(RMS, ROLLOFF, SPS, taps)


def base_case(seed, samples):
    return {
        "seed": seed,
        "samples": {"32": samples, "8": samples},
        "sets": "default",
        "regs": {"AGC": "0x%08X" % AGC_FROZEN},
        "carrier_defaults": {
            "modulation": "qpsk",
            "sps": SPS,
            "rolloff": ROLLOFF,
            "drift_ppm": 0.0,
            "dft": 0.0,
            "rms": RMS,
        },
        "carriers": {},
    }


def write_cases(folder):
    os.makedirs(folder, exist_ok=True)
    level = amplitude()
    cases = {}

    scurve = base_case(71, SCURVE_SAMPLES)
    scurve["carrier_defaults"]["esn0_db"] = SCURVE_ESN0_DB
    for carrier, (mu, epsilon) in enumerate(SCURVE_POINTS):
        scurve["carriers"][str(carrier)] = {
            "mu": mu, "timing": -epsilon, "regs": {"TLOOP": "0x%08X" % SCURVE_TLOOP}}
    cases["timing_scurve"] = scurve

    for length, symbols in JITTER_SYMBOLS.items():
        samples = int((JITTER_SETTLE_SYMBOLS + symbols) * SPS) + 2 * END_MARGIN_SAMPLES
        for name, mu in JITTER_POINTS.items():
            tloop = tm.tloop_for(mu, ROLLOFF, SPS, level, BLT)
            for esn0 in JITTER_ESN0_DB:
                case = base_case(100 + 10 * esn0 + mu + (0 if length == "short" else 50), samples)
                case["carrier_defaults"].update({
                    "mu": mu,
                    "esn0_db": float(esn0),
                    "timing": {"uniform": [-0.1, 0.1]},
                    "drift_ppm": {"sign": [10.0, 60.0]},
                    "regs": {"TLOOP": "0x%08X" % tloop},
                })
                cases["timing_jitter_%s_%s_%ddb" % (length, name, esn0)] = case

    # written under a private name and renamed, because parallel tests may regenerate them
    for name, case in cases.items():
        path = os.path.join(folder, name + ".json")
        partial = "%s.%d" % (path, os.getpid())
        with open(partial, "w") as handle:
            json.dump(case, handle, indent=1)
            handle.write("\n")
        os.replace(partial, path)
    print("%d scenarios in %s, on-time amplitude %.0f" % (len(cases), folder, level))
    return 0


def batch_error(values, batch=50):
    count = len(values) // batch
    if count < 4:
        return float("inf")
    means = values[:count * batch].reshape(count, batch).mean(axis=1)
    return float(np.std(means, ddof=1) / math.sqrt(count))


def probed_symbols(sidecar, probe, carrier):
    firsts, strobes, corrections = probe
    step = tm.carrier_register(sidecar, carrier, "STEP")
    delay = int(math.ceil(48 / sidecar["num_carriers"]))
    samples, fractions, values = tm.reconstruct(firsts[carrier], strobes[carrier],
                                                corrections[carrier], step, delay, carrier)
    count = min(len(samples), len(values))
    return samples[:count], fractions[:count], values[:count]


def scurve_reference(mu, epsilon, clamp, taps, seed):
    gen = tm.generator()
    symbols = SCURVE_REFERENCE_SYMBOLS
    params = dict(gen.CARRIER_DEFAULTS)
    params.update({"modulation": "qpsk", "mu": mu, "sps": SPS, "rolloff": ROLLOFF,
                   "timing": -epsilon, "phase": 0.3, "esn0_db": SCURVE_ESN0_DB, "rms": RMS})
    num = int(symbols * SPS)
    _, i_part, q_part, _ = gen.carrier_samples(params, num, seed, 0)
    y = tm.matched_filter(i_part, q_part, taps)
    # frozen NCO at STEP 2.0: on-time interpolants at n = 2 + 4k with interval 0, so x = y[n - 2]
    ontime = y[np.arange(200, num - 100, 4)]
    mid = y[np.arange(202, num - 100, 4)][:len(ontime) - 1]
    norm = np.array([tm.normalize(complex(v), mu, clamp) for v in ontime])
    d = norm[:-1] - norm[1:]
    u = (d.real * mid.real + d.imag * mid.imag) * 2.0 ** -tm.DETECTOR_SHIFT[mu]
    return float(np.mean(u)), float(np.std(u) / math.sqrt(len(u)))


def scurve(args):
    sidecar, _, _ = tm.read_stimulus(args.stim)
    num = sidecar["num_carriers"]
    probe = tm.read_probe(args.probe, num)
    taps = tm.mf_taps(tm.coefficient_words(ROLLOFF, SPS))
    clamp = (tm.global_register(sidecar, REG_RHO_MIN, RHO_MIN_RESET) & 0xFFFF) * 4096.0
    end = sidecar["samples_per_carrier"] - END_MARGIN_SAMPLES
    rows = []
    failures = []
    for carrier in range(num):
        entry = sidecar["carriers"][carrier]
        mu = entry["mu"]
        try:
            samples, fractions, values = probed_symbols(sidecar, probe, carrier)
        except tm.ProbeError as error:
            failures.append(str(error))
            continue
        error = tm.timing_error(samples, fractions, entry["truth"])
        keep = (samples < end)
        keep[:SCURVE_SKIP_SYMBOLS] = False
        u = values[keep]
        # circular mean, because the error wraps at half a symbol
        epsilon = float(np.angle(np.mean(np.exp(2j * np.pi * error[keep]))) / (2 * np.pi))
        measured = float(np.mean(u))
        measured_error = batch_error(u)
        reference, reference_error = scurve_reference(mu, epsilon, clamp, taps, 1000 + carrier)
        rows.append({"carrier": carrier, "mu": mu, "epsilon": epsilon,
                     "symbols": int(len(u)),
                     "measured": measured, "measured_error": measured_error,
                     "reference": reference, "reference_error": reference_error})

    for mu in (1, 0, -1):
        points = [r for r in rows if r["mu"] == mu]
        if not points:
            continue
        peak = max(abs(r["reference"]) for r in points)
        for r in points:
            sigma = math.hypot(r["measured_error"], r["reference_error"])
            limit = SIGMA_LIMIT * sigma + SCURVE_ALLOWANCE * peak
            r["limit"] = limit
            r["pass"] = abs(r["measured"] - r["reference"]) <= limit
            if not r["pass"]:
                failures.append("carrier %d mu %d epsilon %+.4f: mean u %.1f, NumPy %.1f, limit %.1f"
                                % (r["carrier"], mu, r["epsilon"], r["measured"], r["reference"], limit))

    print("carrier  mu  epsilon  symbols    mean u  +-     NumPy q  +-    limit  result")
    for r in sorted(rows, key=lambda r: (-r["mu"], r["epsilon"])):
        print("%7d %3d %+8.4f %8d %9.1f %5.1f %9.1f %5.1f %7.1f  %s"
              % (r["carrier"], r["mu"], r["epsilon"], r["symbols"], r["measured"],
                 r["measured_error"], r["reference"], r["reference_error"], r["limit"],
                 "pass" if r["pass"] else "FAIL"))

    for mu in (1, 0, -1):
        near = [r for r in rows if r["mu"] == mu and abs(r["epsilon"]) <= 0.11]
        if len(near) < 2:
            if mu == 0:
                failures.append("mu 0: too few points near epsilon 0 for the zero crossing")
            continue
        x = np.array([r["epsilon"] for r in near])
        y = np.array([r["measured"] for r in near])
        slope, intercept = np.polyfit(x, y, 1)
        crossing = -intercept / slope
        sigma = math.sqrt(np.mean([r["measured_error"] ** 2 for r in near]) / len(near)) / abs(slope)
        verdict = ""
        if mu == 0:
            ok = abs(crossing) <= SCURVE_CROSSING_LIMIT
            verdict = " (limit %.3f, %s)" % (SCURVE_CROSSING_LIMIT, "pass" if ok else "FAIL")
            if not ok:
                failures.append("mu 0: zero crossing at epsilon %+.4f" % crossing)
        print("mu %2d: zero crossing at epsilon %+.4f symbol, +-%.4f, slope %.0f per symbol%s"
              % (mu, crossing, sigma, slope, verdict))

    if args.json:
        with open(args.json, "w") as handle:
            json.dump(rows, handle, indent=1)
    for line in failures:
        print("FAIL " + line)
    print("S-CURVE %s" % ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


def jitter(args):
    sidecar, i_part, q_part = tm.read_stimulus(args.stim)
    num = sidecar["num_carriers"]
    probe = tm.read_probe(args.probe, num)
    delay = int(math.ceil(48 / num))
    clamp = (tm.global_register(sidecar, REG_RHO_MIN, RHO_MIN_RESET) & 0xFFFF) * 4096.0
    end = sidecar["samples_per_carrier"] - END_MARGIN_SAMPLES
    start = int(args.settle * SPS)
    failures = []
    ratios = []
    variances = []
    print("carrier  mu  Es/N0  symbols  design var  model var   ratio dB  mean err  result")
    for carrier in range(num):
        entry = sidecar["carriers"][carrier]
        mu = entry["mu"]
        rolloff = entry["rolloff"]
        set_words = tm.coefficient_words(rolloff, sidecar["sets"][entry["set"]]["sps"])
        taps = tm.mf_taps(set_words)
        step_word = tm.carrier_register(sidecar, carrier, "STEP")
        kp, ki = tm.tloop_gains(tm.carrier_register(sidecar, carrier, "TLOOP"))
        try:
            samples, fractions, _ = probed_symbols(sidecar, probe, carrier)
        except tm.ProbeError as error:
            failures.append(str(error))
            continue
        keep = (samples >= start) & (samples < end)
        design = tm.timing_error(samples[keep], fractions[keep], entry["truth"])

        y = tm.matched_filter(i_part[:, carrier], q_part[:, carrier], taps)
        model_n, model_mu, _ = tm.run_loop(y, step_word / float(tm.ONE), mu, kp, ki, clamp, delay)
        model_keep = (model_n >= start) & (model_n < end)
        model = tm.timing_error(model_n[model_keep], model_mu[model_keep], entry["truth"])

        if len(design) < 100 or len(model) < 100:
            failures.append("carrier %d: %d design and %d model symbols in the window"
                            % (carrier, len(design), len(model)))
            continue
        design_var = float(np.var(design))
        model_var = float(np.var(model))
        ratio = 10.0 * math.log10(design_var / model_var)
        ratios.append(ratio)
        variances.append((design_var, model_var))
        ok = abs(ratio) <= JITTER_LIMIT_DB or not args.per_carrier
        if not ok:
            failures.append("carrier %d mu %d Es/N0 %.0f dB: design %.3e, model %.3e, %+.2f dB"
                            % (carrier, mu, entry["esn0_db"], design_var, model_var, ratio))
        print("%7d %3d %6.1f %8d %11.3e %10.3e %+9.2f %+9.4f  %s"
              % (carrier, mu, entry["esn0_db"], len(design), design_var, model_var, ratio,
                 float(np.mean(design)), ("pass" if ok else "FAIL") if args.per_carrier else "-"))
    if ratios:
        print("ratio over %d carriers: mean %+.2f dB, min %+.2f dB, max %+.2f dB"
              % (len(ratios), np.mean(ratios), np.min(ratios), np.max(ratios)))
        pooled = 10.0 * math.log10(sum(d for d, _ in variances) / sum(m for _, m in variances))
        ok = abs(pooled) <= JITTER_LIMIT_DB
        print("pooled variance: design %.3e, model %.3e, %+.2f dB (limit %.1f dB, %s)"
              % (np.mean([d for d, _ in variances]), np.mean([m for _, m in variances]), pooled,
                 JITTER_LIMIT_DB, "pass" if ok else "FAIL"))
        if not ok:
            failures.append("pooled variance %+.2f dB from the model" % pooled)
    for line in failures:
        print("FAIL " + line)
    print("JITTER %s" % ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    cases = commands.add_parser("cases")
    cases.add_argument("--out", required=True)
    curve = commands.add_parser("scurve")
    curve.add_argument("--stim", required=True)
    curve.add_argument("--probe", required=True)
    curve.add_argument("--json")
    jit = commands.add_parser("jitter")
    jit.add_argument("--stim", required=True)
    jit.add_argument("--probe", required=True)
    jit.add_argument("--settle", type=int, default=JITTER_SETTLE_SYMBOLS)
    jit.add_argument("--per-carrier", action="store_true",
                     help="check every carrier, not only the pooled variance")
    args = parser.parse_args()
    if args.command == "cases":
        return write_cases(args.out)
    if args.command == "scurve":
        return scurve(args)
    return jitter(args)


if __name__ == "__main__":
    sys.exit(main())
