#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import pathlib
import re
import sys


SECTIONS = ("data", "files", "totals", "exclusions", "cover points")


def read_points(paths):
    """Merge Verilator coverage files into {key: [attributes, count]} over every instance."""
    points = {}
    for path in paths:
        with open(path, encoding="latin-1") as handle:
            for number, line in enumerate(handle, start=1):
                if line.startswith("#") or not line.strip():
                    continue
                match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    raise SystemExit(f"{path}:{number}: line not understood")
                fields = dict(field.partition("\x02")[::2] for field in match.group(1).split("\x01")[1:])
                kind = fields.get("page", "").split("/")[0]
                key = (fields.get("f", ""), fields.get("l", ""), fields.get("n", ""), fields.get("o", ""), kind)
                if key not in points:
                    points[key] = [fields, 0]
                points[key][1] += int(match.group(2))
    return points


def span(fields):
    """Source lines of a point, from its S attribute."""
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3 or not all(fields):
            raise SystemExit(f"{path}:{number}: expected file, pattern and reason")
        entries.append({"file": fields[0], "pattern": re.compile(fields[1]), "text": fields[1],
                        "reason": fields[2], "points": 0, "line": number})
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", nargs="+", required=True, help="coverage files of the suite")
    parser.add_argument("--newer-than", nargs="*", default=[], help="files every coverage file must postdate")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True, help="source of the bound cover properties")
    parser.add_argument("--table", action="append", default=[], help="generated table, reported apart")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    problems = []
    report = collections.OrderedDict((name, []) for name in SECTIONS)

    # data present and newer than the binaries and sources
    newest = None
    for name in args.newer_than:
        path = pathlib.Path(name)
        if not path.exists():
            problems.append(f"missing: {name}")
        elif newest is None or path.stat().st_mtime > newest[0]:
            newest = (path.stat().st_mtime, name)
    present = []
    for name in args.data:
        path = pathlib.Path(name)
        if not path.exists():
            problems.append(f"coverage file missing: {name}")
        elif newest and path.stat().st_mtime < newest[0]:
            problems.append(f"coverage file older than {newest[1]}: {name}")
        else:
            present.append(name)
    report["data"].append(f"{len(present)} of {len(args.data)} coverage files present and current")
    if problems:
        for problem in problems:
            print(problem)
        print("coverage failed: run make test first, it writes the coverage files")
        return 1

    points = read_points(present)
    exclusions = read_exclusions(pathlib.Path(args.exclusions))
    sources = {}

    def source_line(file_name, number):
        if file_name not in sources:
            try:
                sources[file_name] = pathlib.Path(file_name).read_text(errors="replace").splitlines()
            except OSError:
                sources[file_name] = []
        text = sources[file_name]
        return text[number - 1] if 0 < number <= len(text) else ""

    # code points of rtl/, without the excluded ones
    lines = collections.defaultdict(lambda: collections.defaultdict(bool))
    branches = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    for (file_name, line, _, comment, kind), (fields, count) in sorted(points.items()):
        if not file_name.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        excluded = None
        for entry in exclusions:
            if fnmatch.fnmatch(file_name, entry["file"]) and entry["pattern"].search(source_line(file_name, int(line))):
                excluded = entry
                break
        if excluded:
            excluded["points"] += 1
            continue
        for number in span(fields):
            lines[file_name][number] |= count > 0
        if kind == "v_branch" or comment == "case":
            branches[file_name][0] += 1
            branches[file_name][1] += count > 0
        if count == 0:
            missed[file_name].append(f"{file_name}:{line} {comment}: {source_line(file_name, int(line)).strip()[:70]}")
    if not lines:
        problems.append("no line coverage of rtl/ in the coverage files")

    # per file, then totals with the generated tables apart
    totals = {"rtl": [0, 0, 0, 0], "table": [0, 0, 0, 0]}
    for file_name in sorted(set(lines) | set(branches)):
        line_total = len(lines[file_name])
        line_hit = sum(lines[file_name].values())
        branch_total, branch_hit = branches[file_name]
        group = "table" if file_name in args.table else "rtl"
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[group][index] += value
        report["files"].append(f"{file_name:<34} lines {line_hit:5d} of {line_total:5d}"
                               f"   branches {branch_hit:5d} of {branch_total:5d}")
    for file_name in sorted(missed):
        for text in missed[file_name]:
            report["files"].append("  not hit: " + text)
    for group, label in (("rtl", "hand-written RTL"), ("table", "generated tables")):
        line_hit, line_total, branch_hit, branch_total = totals[group]
        if group == "table" and not args.table:
            continue
        for name, hit, total in (("line", line_hit, line_total), ("branch", branch_hit, branch_total)):
            if total == 0:
                problems.append(f"{label}: no {name} points")
                continue
            percent = 100.0 * hit / total
            verdict = "met" if percent >= args.threshold else "missed"
            report["totals"].append(f"{label} {name} coverage {percent:.1f}% ({hit} of {total}), "
                                    f"target {args.threshold:.0f}% {verdict}")
            if percent < args.threshold:
                problems.append(f"{label} {name} coverage {percent:.1f}% below {args.threshold:.0f}%")

    for entry in exclusions:
        report["exclusions"].append(f"{entry['file']} /{entry['text']}/: {entry['points']} points, {entry['reason']}")
        if entry["points"] == 0:
            problems.append(f"exclusion at {args.exclusions}:{entry['line']} matches no point")
    if not exclusions:
        report["exclusions"].append("none")

    # every cover property of the cover-point module, hit at least once
    declared = re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", pathlib.Path(args.cover_points).read_text(), re.M)
    counts = collections.Counter()
    for (file_name, _, _, comment, kind), (fields, count) in points.items():
        if kind == "v_user" and file_name.endswith(pathlib.Path(args.cover_points).name):
            for name in declared:
                if re.search(r"\b%s\b" % name, comment + " " + fields.get("h", "")):
                    counts[name] += count
    if not declared:
        problems.append("no cover property found in " + args.cover_points)
    for name in declared:
        state = "hit" if counts[name] > 0 else "MISSED"
        report["cover points"].append(f"{name:<28} {counts[name]:10d}  {state}")
        if counts[name] == 0:
            problems.append(f"cover point {name} not hit")

    text = []
    for name, rows in report.items():
        if not rows:
            problems.append(f"report section {name} is empty")
        text.append(f"== {name}")
        text.extend(rows)
    text.append("== result")
    text.extend(problems or ["coverage passed"])
    pathlib.Path(args.report).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.report).write_text("\n".join(text) + "\n")
    for row in text:
        if not row.startswith("  not hit: "):
            print(row)
    print(f"report with every point not hit: {args.report}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
