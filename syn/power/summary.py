#!/usr/bin/env python3
"""Power of the 32-carrier and 4-carrier runs, in total and by unit."""

import argparse
import json
import os
import sys

UNITS = ["u_ingress", "u_mf", "u_interp", "u_ted", "u_cpr", "u_demap", "u_ctx"]
TARGET_RATIO = 0.35


def unit_of(instance, units):
    head = instance.split(".", 1)[0]
    if head in UNITS:
        return head
    return units.get(instance, "top")


def load_unit_map(directory):
    # logic cells of a flat netlist carry numbers, not their unit
    path = os.path.join(directory, "netlist", "units.txt")
    units = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                name, unit = line.rstrip("\n").split("\t")
                units[name] = unit
    return units


def load_design(path):
    with open(path) as handle:
        data = json.load(handle)
    total = data.get("Total", data.get("total"))
    internal = float(total["internal"])
    switching = float(total["switching"])
    leakage = float(total["leakage"])
    return {"dynamic": internal + switching, "leakage": leakage,
            "total": internal + switching + leakage}


def load_units(path, unit_map):
    # OpenSTA writes instance names with sta escapes, which are not valid json
    with open(path) as handle:
        data = json.loads(handle.read().replace("\\[", "[").replace("\\]", "]"))
    rows = data if isinstance(data, list) else data.get("instances", [])
    units = {}
    for row in rows:
        unit = unit_of(row["name"], unit_map)
        dynamic = float(row["internal"]) + float(row["switching"])
        units[unit] = units.get(unit, 0.0) + dynamic
    return units


def load_counts(path):
    if not os.path.exists(path):
        sys.exit("power: %s missing" % path)
    counts = {}
    with open(path) as handle:
        for line in handle:
            key, value = line.split()
            counts[key] = int(value)
    return counts


def steps_ok(directory):
    path = os.path.join(directory, "steps.txt")
    if not os.path.exists(path):
        return ["steps.txt missing"]
    failed = []
    with open(path) as handle:
        for line in handle:
            step, status = line.split()
            if status != "0":
                failed.append("%s exited with %s" % (step, status))
    return failed


def enabled_in(case, carriers):
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases", case + ".json")
    with open(path) as handle:
        spec = json.load(handle)
    default = spec.get("carrier_defaults", {}).get("enable", True)
    listed = spec.get("carriers", {})
    return sum(1 for carrier in range(carriers)
               if listed.get(str(carrier), {}).get("enable", default))


def read_text(path):
    if not os.path.exists(path):
        return "unknown"
    with open(path) as handle:
        return handle.read().strip()


def milliwatts(value):
    return "%.3f" % (value * 1e3)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--start", type=int, required=True)
    parser.add_argument("--window", type=int, required=True)
    parser.add_argument("--carriers", type=int, default=32)
    args = parser.parse_args()

    failed = steps_ok(args.dir)
    if failed:
        sys.exit("power: " + ", ".join(failed))

    unit_map = load_unit_map(args.dir)
    runs = {}
    for annotation, suffix in (("every net", ""), ("state nets", "_state")):
        runs[annotation] = {}
        for case in ("all", "four"):
            base = os.path.join(args.dir, case + suffix)
            run = load_design(base + "_total.json")
            run["units"] = load_units(base + "_instances.json", unit_map)
            run["origins"] = load_counts(base + "_origins.txt")
            runs[annotation][case] = run
        runs[annotation]["ratio"] = (runs[annotation]["four"]["dynamic"] /
                                     runs[annotation]["all"]["dynamic"])

    commit = read_text(os.path.join(args.dir, "commit.txt"))
    times = read_text(os.path.join(args.dir, "times.txt")).replace("\n", ", ")
    sizes = read_text(os.path.join(args.dir, "sizes.txt")).replace("\n", ", ")
    labels = {"all": "%d of %d" % (args.carriers, args.carriers),
              "four": "%d of %d" % (enabled_in("four", args.carriers), args.carriers)}
    lines = [
        "commit: %s" % commit,
        "window: cycles %d to %d of the stream, TT corner, 425 MHz" %
        (args.start, args.start + args.window),
        "step times in seconds: %s" % times,
        "file sizes in bytes: %s" % sizes,
        "",
        "| annotation | run | dynamic mW | leakage mW | total mW | driver pins by origin |",
        "| --- | --- | --- | --- | --- | --- |",
    ]
    for annotation in runs:
        for case in ("all", "four"):
            run = runs[annotation][case]
            origins = ", ".join("%s %d" % item for item in sorted(run["origins"].items()))
            lines.append("| %s | %s | %s | %s | %s | %s |" % (
                annotation, labels[case], milliwatts(run["dynamic"]), milliwatts(run["leakage"]),
                milliwatts(run["total"]), origins))
    lines.append("")
    for annotation in runs:
        lines.append("dynamic ratio %s to %s, %s annotated: %.1f%% (target below %.0f%%)" % (
            labels["four"], labels["all"], annotation, 100.0 * runs[annotation]["ratio"],
            100.0 * TARGET_RATIO))
    lines += ["", "| unit | annotation | %s dynamic mW | %s dynamic mW | ratio |" %
              (labels["all"], labels["four"]), "| --- | --- | --- | --- | --- |"]
    for unit in UNITS + ["top"]:
        for annotation in runs:
            full = runs[annotation]["all"]["units"].get(unit, 0.0)
            four = runs[annotation]["four"]["units"].get(unit, 0.0)
            share = "%.1f%%" % (100.0 * four / full) if full > 0 else "-"
            lines.append("| %s | %s | %s | %s | %s |" % (unit, annotation, milliwatts(full),
                                                         milliwatts(four), share))

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.dir, "summary.md"), "w") as handle:
        handle.write(text)
    with open(os.path.join(args.dir, "summary.json"), "w") as handle:
        json.dump({"runs": runs, "start": args.start, "window": args.window, "commit": commit},
                  handle, indent=1)
    print(text, end="")

    # the target is judged on the run with every net annotated
    ratio = runs["every net"]["ratio"]
    if args.carriers != 32:
        print("power: not the large build, the target does not apply")
    else:
        print("power: %s" % ("met" if ratio < TARGET_RATIO else "missed"))


if __name__ == "__main__":
    main()
