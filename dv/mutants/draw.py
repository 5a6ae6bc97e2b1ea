#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "old", "new", "test", "status", "class", "operator")
SEED = "pozzallo-mutants-1"
SHUF = f"shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:{SEED} -nosalt -pbkdf2 < /dev/zero 2> /dev/null)"

UNIT_TESTS = {
    "pzl_ingress": "unit-ingress",
    "pzl_mf": "unit-mf",
    "pzl_interp": "unit-interp",
    "pzl_ted": "unit-ted",
    "pzl_cpr": "unit-cpr",
    "pzl_demap": "unit-demap",
    "pzl_ctx": "unit-ctx",
}

CONTROL_WORDS = re.compile(
    r"valid|enable|_en\b|state|ptr|pointer|count|cnt|first|apply|applied|pending|mark|full|empty|head|tail|"
    r"lock|slot|target|select|strobe|parity|hold|busy|drain|timer|ready|seq|irq|gap|idle|commit|write|read|"
    r"addr|ontime|started|armed|drop|grant|req|psel|penable|pready|wr_|rd_"
)
LOGIC_LINE = re.compile(r"^\s*(assign\s|if \(|else if \(|wire\b.*=|[\w\[\]\.:+*\- ]+<=|[\w\[\]]+\s*=[^=])")
CONSTANT_RHS = re.compile(r"<=\s*(\{[^;]*\{1'b[01]\}\}|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*;\s*$")
SKIP_LINE = re.compile(r"^\s*(//|`|localparam|parameter|for \(|\$|\.|input|output|module|endmodule|genvar)|if \(!rst_n\)")

ARITHMETIC = re.compile(r" [+\-*] | >>>? | <<< |\?|\$signed| & | \| | \^ ")
COMPARE = re.compile(r" (==|!=|<|>|>=) ")


def in_replication(line, position):
    depth = 0
    for index in range(position - 1, -1, -1):
        if line[index] == ")":
            depth += 1
        elif line[index] == "(":
            if depth == 0:
                return index > 0 and line[index - 1] == "{"
            depth -= 1
    return False


# spaced operators keep the match away from widths, part selects and replication counts
def outside_brackets(line, position):
    balanced = line[:position].count("[") == line[:position].count("]")
    return balanced and not in_replication(line, position)


def classify(line):
    if re.match(r"^\s*(else )?if \(", line) or CONTROL_WORDS.search(line):
        return "control"
    if COMPARE.search(line) and not ARITHMETIC.search(line):
        return "control"
    return "datapath"


def replace_first(pattern, replacement, line):
    for match in re.finditer(pattern, line):
        if outside_brackets(line, match.start()):
            return line[: match.start()] + match.expand(replacement) + line[match.end():]
    return None


def invert_condition(line):
    match = re.match(r"^(\s*(?:else )?if )\((.*)\)( begin)?\s*$", line)
    if not match or match.group(2).strip() == "!rst_n":
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def stuck_enable(line):
    match = re.match(r"^(\s*(?:else )?if )\((.*)\)( begin)?\s*$", line)
    if not match or match.group(2).strip() == "!rst_n":
        return None
    return f"{match.group(1)}(1'b1){match.group(3) or ''}"


def off_by_one(line):
    for match in re.finditer(r"(?<!['\w])(\d+)(?![\w'])", line):
        if outside_brackets(line, match.start()) and "=" in line[: match.start()]:
            value = int(match.group(1))
            return line[: match.start()] + str(value + 1) + line[match.end():]
    return None


def drop_term(line):
    match = re.search(r"^(.*\S)\s[+\-]\s[\w\[\]\.:']+(\s*;\s*)$", line)
    if not match or not outside_brackets(line, len(match.group(1))):
        return None
    return match.group(1) + match.group(2).rstrip()


def swap_operands(line):
    operand = r"([A-Za-z_]\w*(?:\[[^\]]*\])?)"
    match = re.search(operand + r" - " + operand, line)
    if not match or not outside_brackets(line, match.start()):
        return None
    return line[: match.start()] + f"{match.group(2)} - {match.group(1)}" + line[match.end():]


def swap_ternary(line):
    match = re.search(r"\?\s*([^:?;()]+?)\s*:\s*([^:?;()]+?)\s*(?=[;)])", line)
    if not match:
        return None
    return line[: match.start()] + f"? {match.group(2)} : {match.group(1)}" + line[match.end():]


OPERATORS = {
    "control": [
        ("invert condition", invert_condition),
        ("== to !=", lambda line: replace_first(r" == ", " != ", line)),
        ("!= to ==", lambda line: replace_first(r" != ", " == ", line)),
        ("< to <=", lambda line: replace_first(r" < ", " <= ", line)),
        (">= to >", lambda line: replace_first(r" >= ", " > ", line)),
        ("constant off by one", off_by_one),
        ("stuck-at on an enable", stuck_enable),
        ("&& to ||", lambda line: replace_first(r" && ", " || ", line)),
        ("+ to -", lambda line: replace_first(r" \+ ", " - ", line)),
        ("|| to &&", lambda line: replace_first(r" \|\| ", " && ", line)),
    ],
    "datapath": [
        ("+ to -", lambda line: replace_first(r" \+ ", " - ", line)),
        ("- to +", lambda line: replace_first(r" - ", " + ", line)),
        ("swap operands", swap_operands),
        ("drop a term", drop_term),
        ("constant off by one", off_by_one),
        ("swap select", swap_ternary),
        ("& to |", lambda line: replace_first(r" & ", " | ", line)),
        ("invert condition", invert_condition),
        ("== to !=", lambda line: replace_first(r" == ", " != ", line)),
    ],
}


def candidates():
    pools = {"control": [], "datapath": []}
    for unit in UNIT_TESTS:
        for name in unit_files(unit):
            for number, line in enumerate((ROOT / name).read_text().splitlines(), 1):
                if SKIP_LINE.search(line) or not LOGIC_LINE.match(line) or CONSTANT_RHS.search(line):
                    continue
                if "//" in line or "begin :" in line:
                    continue
                group = classify(line)
                if any(operator(line) for _, operator in OPERATORS[group]):
                    pools[group].append(f"{name}:{number}")
    return pools


def shuffled(entries):
    result = subprocess.run(
        ["bash", "-c", f"{SHUF}"], input="\n".join(entries) + "\n", capture_output=True, text=True, check=True
    )
    return result.stdout.split()


def unit_files(unit):
    return sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob(f"{unit}*.v"))


def unit_of(name):
    for unit, test in UNIT_TESTS.items():
        if name in unit_files(unit):
            return unit, test
    raise KeyError(name)


def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=15, help="new rows per group")
    parser.add_argument("--add", action="store_true", help="append to the existing table")
    parser.add_argument("--group", choices=("control", "datapath"), help="draw for one group only")
    args = parser.parse_args()

    if TABLE.exists() and not args.add:
        sys.exit(f"{TABLE.relative_to(ROOT)} exists, use --add to draw more rows")
    rows = read_rows() if TABLE.exists() else []
    taken = {f"{row['file']}:{row['line']}" for row in rows}

    pools = candidates()
    new_rows = []
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for group in [args.group] if args.group else ("control", "datapath"):
        drawn = 0
        for entry in shuffled(sorted(pools[group])):
            if drawn == args.count:
                break
            if entry in taken:
                continue
            name, number = entry.split(":")
            line = (ROOT / name).read_text().splitlines()[int(number) - 1]
            operators = OPERATORS[group]
            start = (next_id - 1) % len(operators)
            for index in range(len(operators)):
                label, operator = operators[(start + index) % len(operators)]
                mutated = operator(line)
                if mutated and mutated != line:
                    break
            unit, test = unit_of(name)
            new_rows.append(
                {
                    "id": f"m{next_id:02d}",
                    "unit": unit,
                    "file": name,
                    "line": number,
                    "old": line.strip(),
                    "new": mutated.strip(),
                    "test": test,
                    "status": "not run",
                    "class": group,
                    "operator": label,
                }
            )
            taken.add(entry)
            next_id += 1
            drawn += 1

    header = [
        "# Deliberate test bugs. Each row is applied to a copy of the tree under build/mutants/<id>/,",
        "# never to the product RTL. Later draws only add rows, and a row leaves only when its line is gone or it does not build.",
        f"# Lines were drawn with: {SHUF} over the sorted control and datapath candidate lists of",
        "# dv/mutants/draw.py, and the operator is the first that applies, starting at id modulo the list.",
        "\t".join(COLUMNS),
    ]
    if TABLE.exists():
        text = TABLE.read_text().rstrip("\n") + "\n"
    else:
        text = "\n".join(header) + "\n"
    for row in new_rows:
        text += "\t".join(str(row[column]) for column in COLUMNS) + "\n"
    TABLE.write_text(text)
    print(f"{len(new_rows)} rows drawn, {len(pools['control'])} control and {len(pools['datapath'])} datapath lines")


if __name__ == "__main__":
    main()
