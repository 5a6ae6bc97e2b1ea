#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
OUT = ROOT / "build/mutants"
COLUMNS = ("id", "unit", "file", "line", "old", "new", "test", "status", "class", "operator")
BUILD_FAILURES = ("Exiting due to", "syntax error", "cc1plus: error", ": error: ")
PROOFS = ROOT / "dv/mutants/eqy"
MAX_WAIVERS = 2


def read_table():
    header, rows = [], []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t"):
            header.append(line)
        elif line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def write_table(header, rows):
    lines = header + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, symlinks=True, ignore=lambda folder, names: (
        [name for name in names if name in ("build", ".git")] if Path(folder) == ROOT else []
    ))


def run_test(tree, test, log, timeout):
    # unit-interp lets verilator create build/<test>/n8, which only works when build/<test> exists
    (tree / "build" / test).mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log, "w") as stream:
        try:
            process = subprocess.run(
                ["make", "--no-print-directory", test], cwd=tree, stdout=stream, stderr=subprocess.STDOUT,
                timeout=timeout,
            )
            code = process.returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.monotonic() - start


def baseline(test, timeout):
    folder = OUT / f"baseline-{test}"
    copy_tree(folder / "tree")
    code, seconds = run_test(folder / "tree", test, folder / "test.log", timeout)
    shutil.rmtree(folder / "tree")
    return code, seconds


def apply_mutant(row, tree):
    target = tree / row["file"]
    lines = target.read_text().split("\n") if target.is_file() else []
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # the rtl is still being edited, so a line that moved within its unit is followed if its text is unique
        matches = []
        for candidate in sorted((tree / "rtl").glob(f"{row['unit']}*.v")):
            for index, line in enumerate(candidate.read_text().split("\n")):
                if line.strip() == row["old"]:
                    matches.append((candidate, index + 1))
        if len(matches) != 1:
            return None
        target, number = matches[0]
        lines = target.read_text().split("\n")
        row["file"] = str(target.relative_to(tree))
        row["line"] = str(number)
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    return target, "\n".join(lines)


# the gold side is the product rtl, the gate side the mutated file written next to the proof's work folder
def prove(row, timeout):
    config = PROOFS / f"{row['id']}.eqy"
    folder = OUT / "eqy" / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    mutated = apply_mutant(row, ROOT)
    if mutated is None:
        return False
    (folder / Path(row["file"]).name).write_text(mutated[1])
    with open(folder / "eqy.log", "w") as stream:
        try:
            process = subprocess.run(
                ["eqy", "-f", "-j", "2", "-d", str((folder / "work").relative_to(ROOT)), str(config.relative_to(ROOT))],
                cwd=ROOT, stdout=stream, stderr=subprocess.STDOUT, timeout=timeout,
                env={**os.environ, "TMPDIR": "/tmp"},
            )
        except subprocess.TimeoutExpired:
            return False
    return process.returncode == 0 and (folder / "work" / "PASS").exists()


def run_mutant(row, limits, proof_timeout):
    folder = OUT / row["id"]
    tree = folder / "tree"
    copy_tree(tree)

    mutated = apply_mutant(row, tree)
    if mutated is None:
        shutil.rmtree(tree)
        return "line gone", 0.0
    mutated[0].write_text(mutated[1])

    code, seconds = run_test(tree, row["test"], folder / "test.log", limits[row["test"]])
    log = (folder / "test.log").read_text(errors="replace")
    if code is None:
        status = "timeout"
    elif code == 0:
        status = "survived"
    elif any(marker in log for marker in BUILD_FAILURES):
        status = "no build"
    else:
        status = "killed"
    shutil.rmtree(tree)

    # a survivor passes only with a written waiver or a proof that still holds
    if status == "survived" and row["status"].startswith("waived"):
        status = row["status"]
    elif status == "survived" and (PROOFS / f"{row['id']}.eqy").exists():
        start = time.monotonic()
        if prove(row, proof_timeout):
            status = f"equivalent, proved by eqy with dv/mutants/eqy/{row['id']}.eqy"
        else:
            status = "survived, eqy proof failed or timed out"
        seconds += time.monotonic() - start
    return status, seconds


def accepted(status):
    return status == "killed" or status.startswith("equivalent") or status.startswith("waived")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when empty")
    parser.add_argument("--tests", default="", help="comma separated tests to run, all when empty")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds for a baseline run")
    parser.add_argument("--proof-timeout", type=int, default=600, help="wall-clock seconds for an eqy proof")
    parser.add_argument("--update-table", action="store_true", help="write the status column of the table")
    args = parser.parse_args()

    header, rows = read_table()
    waived = [row["id"] for row in rows if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waived rows ({' '.join(waived)}), at most {MAX_WAIVERS} are allowed")
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    if args.tests:
        selected = [row for row in selected if row["test"] in args.tests.split(",")]
    if not selected:
        sys.exit("no mutant selected")
    OUT.mkdir(parents=True, exist_ok=True)

    # the unmutated tree must pass a test before its mutants mean anything
    limits, broken = {}, {}
    tests = sorted({row["test"] for row in selected})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = list(pool.map(lambda test: baseline(test, args.timeout), tests))
    for test, (code, seconds) in zip(tests, baselines):
        print(f"baseline {test}: {'pass' if code == 0 else 'fail'} in {seconds:.0f} s", flush=True)
        if code == 0:
            limits[test] = max(300, int(3 * seconds))
        else:
            broken[test] = "timeout" if code is None else f"exit {code}"

    results = {}
    runnable = [row for row in selected if row["test"] in limits]
    for row in selected:
        if row["test"] in broken:
            results[row["id"]] = (f"not run, {row['test']} fails unmutated", 0.0)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in zip(runnable, pool.map(lambda row: run_mutant(row, limits, args.proof_timeout), runnable)):
            results[row["id"]] = outcome
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}: {outcome[0]}", flush=True)

    report = ["id\tunit\ttest\tstatus\tseconds"]
    for row in selected:
        status, seconds = results[row["id"]]
        report.append(f"{row['id']}\t{row['unit']}\t{row['test']}\t{status}\t{seconds:.0f}")
    (OUT / "results.tsv").write_text("\n".join(report) + "\n")

    if args.update_table:
        for row in rows:
            if row["id"] in results:
                row["status"] = results[row["id"]][0]
        write_table(header, rows)

    counts = {}
    for status, _ in results.values():
        key = status.split(",")[0]
        counts[key] = counts.get(key, 0) + 1
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))

    # survivors, rows that do not build, lost lines, time-outs and broken baselines all fail the run
    failed = [row for row in selected if not accepted(results[row["id"]][0])]
    for row in failed:
        print(f"FAIL {row['id']} {results[row['id']][0]}: {row['file']}:{row['line']} {row['old']} -> {row['new']}")
    if failed:
        print(f"FAIL: mutants, {len(failed)} of {len(selected)} rows neither killed, proved nor waived")
        return 1
    print(f"PASS: mutants, {len(selected)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
