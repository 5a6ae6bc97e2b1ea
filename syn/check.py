#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

FLOP_LIMIT = 4096
CELL_LIMIT = 40000
TOP = "pzl_demod"
FLOP_TYPES = ("$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$aldffe", "$dffsr", "$dffsre")
LATCH_CELLS = re.compile(r"^(DHLx|DLLx)")
NETLIST_CELL = re.compile(r"^\s*([A-Za-z]\w*)\s+(\\\S+|\w+)\s*\(")


def read_text(path):
    path = Path(path)
    return path.read_text() if path.is_file() else None


def module_stats(text):
    # stat -width lists "count type_width" per module
    modules = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^=== (\S+) ===", line)
        if header:
            name = header.group(1)
            modules[name] = {"flop_bits": 0, "tiles": 0, "memories": []}
            continue
        entry = re.match(r"^\s+(\d+)\s+(\S+)$", line)
        if not name or not entry:
            continue
        count, cell = int(entry.group(1)), entry.group(2)
        typed = re.match(r"^(\$\w+?)_(\d+)$", cell)
        if typed and typed.group(1) in FLOP_TYPES:
            modules[name]["flop_bits"] += count * int(typed.group(2))
        elif cell.startswith("$mem"):
            modules[name]["memories"].append(cell)
        elif cell.startswith("fakeregfile_"):
            modules[name]["tiles"] += count
    return modules


def netlist_cells(text):
    cells = defaultdict(int)
    flop_groups = defaultdict(int)
    for line in text.splitlines():
        match = NETLIST_CELL.match(line)
        if not match or match.group(1) == "module":
            continue
        cell, instance = match.group(1), match.group(2).lstrip("\\")
        cells[cell] += 1
        if cell.startswith("DFF") or cell.startswith("ASYNC_DFF"):
            base = re.sub(r"\$_.*$", "", instance)
            base = re.sub(r"\[\d+\]", "[*]", base)
            flop_groups[base] += 1
    return cells, flop_groups


def cell_total(stat_text):
    for line in stat_text.splitlines():
        match = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
        if match:
            return int(match.group(1))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    args = parser.parse_args()
    out = Path(args.out)

    result = {"top": args.top, "problems": []}
    problems = result["problems"]

    steps = {}
    for line in (read_text(out / "steps.txt") or "").splitlines():
        step, code = line.split()
        steps[step] = int(code)
    for step in ("precheck", "synth", "sta"):
        if steps.get(step) != 0:
            problems.append(f"{step} did not complete")

    # rtl checks
    initial = read_text(out / "initial_values.txt")
    if initial is None:
        problems.append("initial value check did not run")
    elif initial.strip():
        problems.append("initial values: " + " ".join(initial.split()[:5]))
    latches = read_text(out / "latches.txt")
    if latches is None:
        problems.append("latch check did not run")
    elif latches.strip():
        problems.append("latches: " + " ".join(latches.split()[:5]))
    rtl_check = read_text(out / "rtl_check.txt") or ""
    synth_check = read_text(Path(args.reports) / "synth_check.txt") or ""
    if "logic loop" in rtl_check or "logic loop" in synth_check:
        problems.append("combinational loop")

    # ram wrapper mapping
    rtl_stat = read_text(out / "rtl_stat.txt")
    rams = []
    gates_expected = 0
    if rtl_stat:
        for name, stats in module_stats(rtl_stat).items():
            if name.startswith("pzl_clock_gate"):
                gates_expected += 1
            if not name.startswith("pzl_ram_1r1w"):
                continue
            instance = name.split("$", 1)[-1]
            rams.append({"instance": instance, "tiles": stats["tiles"], "flop_bits": stats["flop_bits"]})
            # a flop view holds at most FLOP_LIMIT bits plus its read register
            if stats["tiles"] == 0 and stats["flop_bits"] > FLOP_LIMIT + FLOP_LIMIT // 8:
                problems.append(f"{instance} keeps {stats['flop_bits']} bits in flops")
    result["rams"] = rams

    # arrays left to the flow must be small or read-only
    memories = read_text(Path(args.results) / "mem.json")
    if memories:
        roms = []
        for module in json.loads(memories)["modules"].values():
            for name, cell in module["cells"].items():
                if not cell["type"].startswith("$mem"):
                    continue
                size = int(cell["parameters"]["SIZE"], 2)
                width = int(cell["parameters"]["WIDTH"], 2)
                if int(cell["parameters"]["WR_PORTS"], 2) == 0:
                    roms.append(f"{size}x{width}")
                elif size * width > FLOP_LIMIT:
                    problems.append(f"array {name} of {size * width} bits outside pzl_ram_1r1w")
        result["roms"] = roms

    # netlist
    netlist = read_text(Path(args.results) / "1_2_yosys.v")
    stat = read_text(Path(args.reports) / "synth_stat.txt")
    if netlist and stat:
        cells, flop_groups = netlist_cells(netlist)
        result["cells"] = cell_total(stat)
        result["flops"] = sum(count for cell, count in cells.items() if cell.startswith("DFF"))
        result["tiles"] = sum(count for cell, count in cells.items() if cell.startswith("fakeregfile_"))
        result["clock_gates"] = cells.get("ICGx1_ASAP7_75t_R", 0)
        if any(LATCH_CELLS.match(cell) for cell in cells):
            problems.append("latch cells in the netlist")
        if "OPENROAD_CLKGATE" in cells or any(cell.startswith("pzl_clock_gate") for cell in cells):
            problems.append("clock gate not mapped to ICGx1_ASAP7_75t_R")
        tiles_expected = sum(ram["tiles"] for ram in rams)
        if result["tiles"] != tiles_expected:
            problems.append(f"{result['tiles']} tiles in the netlist, {tiles_expected} in the rtl")
        if result["clock_gates"] != gates_expected:
            problems.append(f"{result['clock_gates']} clock gates in the netlist, {gates_expected} in the rtl")
        large = sorted(
            ((bits, name) for name, bits in flop_groups.items() if bits > FLOP_LIMIT), reverse=True
        )
        result["large_registers"] = [{"name": name, "bits": bits} for bits, name in large]
        result["largest_registers"] = [
            {"name": name, "bits": bits} for name, bits in sorted(flop_groups.items(), key=lambda item: -item[1])[:8]
        ]
        for bits, name in large:
            problems.append(f"register {name} holds {bits} bits outside pzl_ram_1r1w")
        # pzl_mf is laid out as its rails plus the rest, which syn/summary.py checks
        if args.top not in (TOP, "pzl_mf") and result["cells"] is not None and result["cells"] > CELL_LIMIT:
            problems.append(f"{result['cells']} cells, above the {CELL_LIMIT} layout limit")
    else:
        problems.append("no netlist")

    # timing
    timing = read_text(out / "timing.txt")
    if timing:
        for line in timing.splitlines():
            key, _, value = line.partition(" ")
            result[key] = value
        if result.get("reg_slack") not in (None, "none") and float(result["reg_slack"]) < 0:
            problems.append(f"register to register slack {result['reg_slack']} ps")
        if result.get("slack") in (None, "none"):
            problems.append("no timed path")
        elif float(result["slack"]) < 0:
            problems.append(f"setup slack {result['slack']} ps")
    else:
        problems.append("no timing report")

    result["status"] = "fail" if problems else "pass"
    (out / "result.json").write_text(json.dumps(result, indent=2) + "\n")

    print(
        f"synth {args.top}: {result['status']}, cells {result.get('cells')}, "
        f"slack {result.get('slack')} ps, depth {result.get('depth')}"
    )
    for problem in problems:
        print(f"synth {args.top}: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
