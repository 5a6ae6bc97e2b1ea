#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time


def read_table(path, required):
    """Return (name, rest of line) pairs of a list file, skipping blanks and comments."""
    entries = []
    if not path.exists():
        if required:
            sys.exit(f"test list {path} not found")
        return entries
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: expected a name and a command or reason")
        entries.append((fields[0], fields[1]))
    return entries


def read_known(path):
    """Return {test: (line, reason)} from the known-issues file, fields split by " | "."""
    known = {}
    for name, rest in read_table(path, required=False):
        fields = [field.strip() for field in rest.lstrip("|").split(" | ")]
        if len(fields) != 2 or not all(fields):
            sys.exit(f"{path}: {name}: expected the test name, the line it prints and a reason")
        known[name] = (fields[0], fields[1])
    return known


# any of these in the log of a listed test is a failure outside its known check
FAILURE_PATTERNS = re.compile(
    r"^FAIL |%Error|%Fatal|Assertion|TEST FAILED|watchdog|Traceback|ERROR|Segmentation fault"
    r"|core dumped|Aborted|Killed|^missed check: ")


def outside_known_check(log_path, line, name):
    """None when the log shows the known check as the only failure, otherwise the reason."""
    try:
        lines = [text.rstrip() for text in log_path.read_text(errors="replace").splitlines()]
    except OSError as error:
        return f"log unreadable: {error}"
    if line not in lines:
        return "the known-issue line is missing"
    for text in lines:
        if text == line:
            continue
        if FAILURE_PATTERNS.search(text):
            return f"log shows: {text[:120]}"
        # make reports the failing recipe, which must be the test's own
        if text.startswith("make") and "***" in text and not text.endswith(f"{name}] Error 1"):
            return f"log shows: {text[:120]}"
    return None


def run_one(name, command, log_dir, timeout):
    log_path = log_dir / f"{name}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(
            command, shell=True, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
            status = "pass" if returncode == 0 else f"exit {returncode}"
        except subprocess.TimeoutExpired:
            # the command runs in its own session, so its children go with it
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = f"timeout after {timeout} s"
    return name, status, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--logs", default="build/infra/test")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--not-run", metavar="REASON",
                        help="report every test as failed without running it")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = read_table(pathlib.Path(args.list), required=True)
    known = read_known(pathlib.Path(args.known))
    names = [name for name, _ in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"duplicate test names in {args.list}: {' '.join(duplicates)}")
    if args.names:
        unknown = [name for name in args.names if name not in names]
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(unknown)}")
        tests = [(name, command) for name, command in tests if name in args.names]
    if not tests:
        sys.exit(f"no tests in {args.list}")

    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)

    passed = []
    failed = []
    known_failed = []
    known_passed = []
    def record(name, status, seconds, log_path):
        if status == "pass":
            passed.append(name)
            label = "PASS"
            if name in known:
                known_passed.append(name)
                label = "PASS (listed as known issue)"
        elif name in known and status.startswith("exit"):
            reason = outside_known_check(log_path, known[name][0], name)
            if reason is None:
                known_failed.append(name)
                label = f"KNOWN ({status})"
            else:
                failed.append(name)
                label = f"FAIL ({status}, {reason})"
        else:
            failed.append(name)
            label = f"FAIL ({status})"
        print(f"{label:<32} {name:<28} {seconds:7.1f} s  {log_path}", flush=True)

    if args.not_run:
        for name, _ in tests:
            record(name, f"not run, {args.not_run}", 0.0, log_dir / f"{name}.log")
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(run_one, name, command, log_dir, args.timeout)
                       for name, command in tests]
            for future in concurrent.futures.as_completed(futures):
                record(*future.result())

    for name in sorted(failed):
        print(f"failed: {name}, see {log_dir / (name + '.log')}")
    for name in sorted(known_failed):
        print(f"known issue: {name}: {known[name][0]}: {known[name][1]}")
    for name in sorted(known_passed):
        print(f"known issue now passes, take it off {args.known}: {name}")
    stale = sorted(set(known) - set(names))
    for name in stale:
        print(f"known issue not in {args.list}: {name}")
    if known:
        print(f"{len(known_failed)} known issues")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
