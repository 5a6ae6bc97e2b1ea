#!/usr/bin/env python3
"""Power of the 32-carrier and 4-carrier runs, in total and by unit."""

import argparse
import json
import os
import sys

UNITS = ["u_ingress", "u_mf", "u_interp", "u_ted", "u_cpr", "u_demap", "u_ctx"]
CASES = ["all", "four"]
TARGET_RATIO = 0.35

# least share of the cells of each kind that must take their activity from the VCD
MATCH_LIMIT = 0.95
REQUIRED_KINDS = ["flop", "gate", "tile"]


class Missing(Exception):
    pass


def read_json(path):
    if not os.path.exists(path):
        raise Missing("%s missing" % path)
    # OpenSTA escapes brackets in instance names, which json does not allow
    with open(path) as handle:
        text = handle.read().replace("\\[", "[").replace("\\]", "]")
    try:
        return json.loads(text)
    except ValueError as error:
        raise Missing("%s unreadable: %s" % (path, error))


def read_counts(path, fields):
    if not os.path.exists(path):
        raise Missing("%s missing" % path)
    rows = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != fields + 1:
                raise Missing("%s: unparsed line %r" % (path, line))
            rows[words[0]] = [int(word) for word in words[1:]]
    if not rows:
        raise Missing("%s empty" % path)
    return rows


def dynamic(row):
    return float(row["internal"]) + float(row["switching"])


def load_case(directory, case):
    base = os.path.join(directory, case)
    total = read_json(base + "_total.json").get("Total")
    if total is None:
        raise Missing("%s_total.json has no Total" % base)
    units = {"top": 0.0}
    for row in read_json(base + "_units.json"):
        # a unit flattened into the top leaves its cells and kept modules
        # there, named after its instance
        unit = row["name"].split(".", 1)[0]
        if unit not in UNITS:
            unit = "top"
        units[unit] = units.get(unit, 0.0) + dynamic(row)
    for unit in UNITS:
        if unit not in units:
            raise Missing("%s_units.json has no %s" % (base, unit))
    return {
        "dynamic": dynamic(total),
        "leakage": float(total["leakage"]),
        "units": units,
        "cells": read_counts(base + "_cells.txt", 2),
        "origins": read_counts(base + "_origins.txt", 1),
    }


def failed_steps(directory):
    path = os.path.join(directory, "steps.txt")
    if not os.path.exists(path):
        return ["steps.txt missing"]
    failed = []
    with open(path) as handle:
        for line in handle:
            step, status = line.split()
            if status != "0":
                failed.append("%s exited with %s" % (step, status))
    steps = {line.split()[0] for line in open(path)}
    for case in CASES:
        for name in ("sim", "names", "sta"):
            if "%s_%s" % (case, name) not in steps:
                failed.append("%s_%s did not run" % (case, name))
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
    return "%.2f" % (value * 1e3)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--start", type=int, required=True)
    parser.add_argument("--window", type=int, required=True)
    parser.add_argument("--carriers", type=int, default=32)
    args = parser.parse_args()

    failed = failed_steps(args.dir)
    if failed:
        sys.exit("power: " + ", ".join(failed))
    try:
        runs = {case: load_case(args.dir, case) for case in CASES}
    except Missing as error:
        sys.exit("power: %s" % error)

    # every kind must be matched, in both runs
    errors = []
    for case in CASES:
        cells = runs[case]["cells"]
        for kind in REQUIRED_KINDS:
            if cells.get(kind, [0, 0])[0] == 0:
                errors.append("%s: no %s cell in the netlist" % (case, kind))
        for kind, (total, annotated) in cells.items():
            if total and annotated < MATCH_LIMIT * total:
                errors.append("%s: %d of %d %s cells annotated, below %.0f%%" %
                              (case, annotated, total, kind, 100 * MATCH_LIMIT))

    ratio = runs["four"]["dynamic"] / runs["all"]["dynamic"]
    labels = {case: "%d of %d" % (enabled_in(case, args.carriers), args.carriers)
              for case in CASES}
    lines = [
        "commit: %s" % read_text(os.path.join(args.dir, "commit.txt")),
        "window: cycles %d to %d of the stream, TT corner, 425 MHz" %
        (args.start, args.start + args.window - 1),
        "step times in seconds: %s" %
        read_text(os.path.join(args.dir, "times.txt")).replace("\n", ", "),
        "",
        "| run | kind | cells | annotated from the VCD | share |",
        "| --- | --- | --- | --- | --- |",
    ]
    for case in CASES:
        for kind, (total, annotated) in sorted(runs[case]["cells"].items()):
            share = "%.2f%%" % (100.0 * annotated / total) if total else "-"
            lines.append("| %s | %s | %d | %d | %s |" % (labels[case], kind, total, annotated,
                                                         share))
    lines += ["", "| run | driver pins by origin |", "| --- | --- |"]
    for case in CASES:
        origins = ", ".join("%s %d" % (origin, count[0])
                            for origin, count in sorted(runs[case]["origins"].items()))
        lines.append("| %s | %s |" % (labels[case], origins))
    lines += ["", "| run | dynamic mW | leakage mW |", "| --- | --- | --- |"]
    for case in CASES:
        lines.append("| %s | %s | %s |" % (labels[case], milliwatts(runs[case]["dynamic"]),
                                          milliwatts(runs[case]["leakage"])))
    lines += ["", "dynamic ratio %s to %s: %.1f%% (target below %.0f%%)" %
              (labels["four"], labels["all"], 100.0 * ratio, 100.0 * TARGET_RATIO)]
    lines += ["", "| unit | %s dynamic mW | %s dynamic mW | ratio |" %
              (labels["all"], labels["four"]), "| --- | --- | --- | --- |"]
    for unit in UNITS + ["top"]:
        full = runs["all"]["units"][unit]
        four = runs["four"]["units"][unit]
        share = "%.1f%%" % (100.0 * four / full) if full > 0 else "-"
        lines.append("| %s | %s | %s | %s |" % (unit, milliwatts(full), milliwatts(four), share))

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.dir, "summary.md"), "w") as handle:
        handle.write(text)
    with open(os.path.join(args.dir, "summary.json"), "w") as handle:
        json.dump({"runs": runs, "ratio": ratio, "errors": errors}, handle, indent=1)
    print(text, end="")

    if errors:
        sys.exit("power: " + "; ".join(errors))
    if args.carriers != 32:
        print("power: not the large build, the target does not apply")
    else:
        print("power: target %s" % ("met" if ratio < TARGET_RATIO else "missed"))


if __name__ == "__main__":
    main()
