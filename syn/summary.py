#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

CELL_LIMIT = 40000
COLUMNS = ("top", "status", "cells", "layout_cells", "flops", "tiles", "clock_gates", "slack", "depth", "start", "end")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--carriers", required=True)
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    rows = []
    failed = 0
    for target in args.targets:
        path = Path(args.dir) / f"{target}_n{args.carriers}" / "result.json"
        if path.is_file():
            result = json.loads(path.read_text())
        else:
            result = {"top": target, "status": "not run", "problems": ["no result"]}
        if result["status"] != "pass":
            failed += 1
        rows.append(result)

    # the matched filter wrapper is laid out apart from its two rails
    results = {result["top"]: result for result in rows}
    if "pzl_mf" in results and results["pzl_mf"].get("cells") is not None:
        mf = results["pzl_mf"]
        rail = results.get("pzl_mf_rail", {}).get("cells")
        if rail is None:
            mf["problems"].append("layout size unknown without pzl_mf_rail")
        else:
            mf["layout_cells"] = mf["cells"] - 2 * rail
            if mf["layout_cells"] > CELL_LIMIT:
                mf["problems"].append(f"{mf['layout_cells']} cells outside the rails, above {CELL_LIMIT}")
        if mf["problems"] and mf["status"] == "pass":
            mf["status"] = "fail"
            failed += 1

    lines = ["| " + " | ".join(COLUMNS) + " |", "|" + " --- |" * len(COLUMNS)]
    for result in rows:
        lines.append("| " + " | ".join(str(result.get(column, "")) for column in COLUMNS) + " |")
    lines.append("")
    for result in rows:
        for problem in result.get("problems", []):
            lines.append(f"{result['top']}: {problem}")
    text = "\n".join(lines) + "\n"
    (Path(args.dir) / f"summary_n{args.carriers}.md").write_text(text)
    print(text, end="")
    print(f"synth: {len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
