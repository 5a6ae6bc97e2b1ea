#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

from check import layout_blocks, plan_members, read_results

COLUMNS = ("top", "status", "cells", "layout_cells", "flops", "tiles", "clock_gates", "slack", "depth", "start", "end")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--carriers", required=True)
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    rows = []
    for target in args.targets:
        path = Path(args.dir) / f"{target}_n{args.carriers}" / "result.json"
        if path.is_file():
            result = json.loads(path.read_text())
        else:
            result = {"top": target, "status": "not run", "problems": ["no result"]}
        rows.append(result)

    # layout blocks again now that every sub-block run has finished
    for result in rows:
        if result.get("cells") is None:
            continue
        members = plan_members(result["top"])
        results = read_results(args.dir, args.carriers, members)
        blocks, problems = layout_blocks(result["top"], result["cells"], results)
        result["layout_blocks"] = blocks
        result["layout_problems"] = problems
        result["layout_cells"] = max(blocks.values()) if blocks and not problems else ""
        result["status"] = "fail" if result.get("problems") or problems else "pass"
    failed = sum(1 for result in rows if result["status"] != "pass")

    lines = ["| " + " | ".join(COLUMNS) + " |", "|" + " --- |" * len(COLUMNS)]
    for result in rows:
        lines.append("| " + " | ".join(str(result.get(column, "")) for column in COLUMNS) + " |")
    lines.append("")
    for result in rows:
        for problem in result.get("problems", []) + result.get("layout_problems", []):
            lines.append(f"{result['top']}: {problem}")
    text = "\n".join(lines) + "\n"
    (Path(args.dir) / f"summary_n{args.carriers}.md").write_text(text)
    print(text, end="")
    print(f"synth: {len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
