#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

FLOP_LIMIT = 4096
CELL_LIMIT = 40000
FLOP_TYPES = ("$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$aldffe", "$dffsr", "$dffsre")

# every synthesized module is laid out whole or as the listed sub-blocks,
# each run on its own, plus the rest
LAYOUT_PLANS = {
    "pzl_demod": {
        "pzl_ingress": 1,
        "pzl_mf": 1,
        "pzl_interp": 1,
        "pzl_ted": 1,
        "pzl_cpr": 1,
        "pzl_demap": 1,
        "pzl_ctx": 1,
    },
    "pzl_ingress": {},
    "pzl_mf": {"pzl_mf_rail": 2},
    "pzl_mf_rail": {},
    "pzl_interp": {"pzl_interp_farrow": 2},
    "pzl_interp_farrow": {},
    "pzl_ted": {"pzl_ted_lock": 1, "pzl_cordic": 1, "pzl_ted_norm_recip": 1},
    "pzl_ted_lock": {},
    "pzl_cordic": {},
    "pzl_ted_norm_recip": {},
    "pzl_cpr": {"pzl_cpr_detect": 1},
    "pzl_cpr_detect": {},
    "pzl_demap": {"pzl_demap_project": 1, "pzl_demap_maxlog": 1, "pzl_demap_est": 1, "pzl_demap_avg": 1},
    "pzl_demap_metric": {"pzl_demap_project": 1, "pzl_demap_maxlog": 1},
    "pzl_demap_project": {},
    "pzl_demap_maxlog": {},
    "pzl_demap_est": {},
    "pzl_demap_avg": {},
    "pzl_ctx": {"pzl_ctx_apb": 1},
    "pzl_ctx_apb": {},
    "pzl_ctx_egress": {},
}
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


def cell_breakdown(text, total):
    """Mapped cells by kind. ABC merges the arithmetic and the multiplexers
    of a flattened netlist, so they stay one figure."""
    kinds = defaultdict(int)
    for line in text.splitlines():
        match = NETLIST_CELL.match(line)
        if not match or match.group(1) == "module":
            continue
        cell, instance = match.group(1), match.group(2)
        if cell.startswith("ASYNC_DFF") or cell.startswith("DFFASR"):
            kinds["reset_flops"] += 1
        elif cell.startswith("DFF"):
            kinds["array_flops" if ".g_flops." in instance else "pipeline_flops"] += 1
        elif cell == "ICGx1_ASAP7_75t_R":
            kinds["clock_gates"] += 1
        elif cell.startswith("fakeregfile_"):
            kinds["tiles"] += 1
    kinds["combinational"] = total - sum(kinds.values())
    return dict(kinds)


def rtl_operators(stat_text):
    """Word-level operators of the elaborated design, from its hierarchy total."""
    section = stat_text.split("=== design hierarchy ===")[-1]
    operators = defaultdict(int)
    for line in section.splitlines():
        entry = re.match(r"^\s+(\d+)\s+\$(\w+?)_(\d+)$", line)
        if not entry:
            continue
        count, kind, width = int(entry.group(1)), entry.group(2), int(entry.group(3))
        if kind in ("mul", "macc"):
            operators["multipliers"] += count
        elif kind in ("add", "sub", "neg", "alu"):
            operators["adder_bits"] += count * width
        elif kind in ("mux", "pmux", "bmux", "shiftx", "shl", "shr", "sshl", "sshr", "shift"):
            operators["mux_bits"] += count * width
    return dict(operators)


def cell_total(stat_text):
    for line in stat_text.splitlines():
        match = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
        if match:
            return int(match.group(1))
    return None


def layout_blocks(top, cells, results):
    """Cells per layout block of top and the problems found, with results
    mapping each module name to the contents of its result.json."""
    if top not in LAYOUT_PLANS:
        return {}, [f"no layout plan for {top}"]
    if cells is None:
        return {}, [f"layout size of {top} unknown without a cell count"]
    blocks = {}
    problems = []
    rest = cells
    for block, count in LAYOUT_PLANS[top].items():
        block_cells = results.get(block, {}).get("cells")
        if block_cells is None:
            problems.append(f"layout size unknown without a synthesis result of {block}")
            continue
        rest -= count * block_cells
        inner_blocks, inner_problems = layout_blocks(block, block_cells, results)
        blocks.update(inner_blocks)
        problems += inner_problems
    if problems:
        return blocks, problems
    name = f"{top} rest" if LAYOUT_PLANS[top] else top
    blocks[name] = rest
    if rest > CELL_LIMIT:
        problems.append(f"layout block {name} has {rest} cells, above the {CELL_LIMIT} limit")
    return blocks, problems


def plan_members(top):
    members = set()
    for block in LAYOUT_PLANS.get(top, {}):
        members |= {block} | plan_members(block)
    return members


def read_results(folder, carriers, names):
    results = {}
    for name in names:
        text = read_text(Path(folder) / f"{name}_n{carriers}" / "result.json")
        if text:
            results[name] = json.loads(text)
    return results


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
        if result["cells"] is not None:
            result["breakdown"] = cell_breakdown(netlist, result["cells"])
        if rtl_stat:
            result["rtl_operators"] = rtl_operators(rtl_stat)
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
        # sub-blocks are read from their own runs, and syn/summary.py checks again after all runs
        carriers = out.name.rsplit("_n", 1)[-1]
        blocks, layout_problems = layout_blocks(
            args.top, result["cells"], read_results(out.parent, carriers, plan_members(args.top))
        )
        result["layout_blocks"] = blocks
        result["layout_problems"] = layout_problems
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

    result["status"] = "fail" if problems or result.get("layout_problems") else "pass"
    (out / "result.json").write_text(json.dumps(result, indent=2) + "\n")

    print(
        f"synth {args.top}: {result['status']}, cells {result.get('cells')}, "
        f"slack {result.get('slack')} ps, depth {result.get('depth')}"
    )
    for problem in problems + result.get("layout_problems", []):
        print(f"synth {args.top}: {problem}")
    return 1 if result["status"] == "fail" else 0


if __name__ == "__main__":
    sys.exit(main())
