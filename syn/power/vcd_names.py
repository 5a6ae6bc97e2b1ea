#!/usr/bin/env python3
"""Rename the registers, clock gates and tiles of an RTL VCD to the netlist pins they match."""

import argparse
import re
import sys

# yosys names a flop after the register bit it holds and its own cell type
FLOP_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
TILE_PORTS = {"rdata_out", "raddr_in", "ren_in", "wdata_in", "waddr_in", "wen_in", "wmask_in"}
INVERT = {"0": "1", "1": "0"}


def pin_name(instance, pin):
    return instance.replace("[", "\\[").replace("]", "\\]") + "/" + pin


def read_cells(path):
    bits = {}
    scopes = {}
    ports = set()
    with open(path) as handle:
        for line in handle:
            kind, ref, name = line.split()
            dotted = name.replace("/", ".")
            if kind == "port":
                ports.add(re.sub(r"\[\d+\]$", "", name))
            elif kind in ("flop", "latch"):
                # an ASAP7 flop has only QN, the inverse of the register bit
                output = "QN" if "QN" in ref else "Q"
                bits.setdefault(FLOP_SUFFIX.sub("", dotted), []).append(
                    (pin_name(name, output), output == "QN"))
            elif kind == "gate":
                scope = dotted.rsplit(".", 1)[0]
                bits.setdefault(scope + ".gated_clk", []).append((pin_name(name, "GCLK"), False))
                bits.setdefault(scope + ".enable", []).append((pin_name(name, "ENA"), False))
            elif kind == "tile":
                scopes[dotted] = name
    return bits, scopes, ports


def var_bits(name, width, select):
    if width == 1 and not select:
        return [(name, 0)]
    left, _, right = select.strip("[]").partition(":")
    msb = int(left)
    lsb = int(right) if right else msb
    step = -1 if msb >= lsb else 1
    return [("%s[%d]" % (name, msb + step * position), position) for position in range(width)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("--cells", required=True, help="cell list written by cells.tcl")
    parser.add_argument("--scope", default="TOP.pzl_demod")
    args = parser.parse_args()

    bits, tile_scopes, ports = read_cells(args.cells)
    scope = args.scope.split(".")
    top = scope[-1]

    # code -> width and the (position, new code, inverted) of each matched bit
    targets = {}
    widths = {}
    passed = set()
    declarations = []
    preamble = []
    path = []
    count = 0
    with open(args.source, encoding="latin-1") as source, \
            open(args.target, "w", encoding="latin-1") as target:
        for line in source:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                path.append(words[2])
            elif words[0] == "$upscope":
                path.pop()
            elif words[0] == "$var":
                if path[:len(scope)] != scope:
                    continue
                width, code, name = int(words[2]), words[3], words[4]
                select = words[5] if words[5] != "$end" else ""
                below = path[len(scope):]
                if not below and name in ports:
                    declarations.append(line)
                    passed.add(code)
                    widths[code] = width
                    continue
                prefix = ".".join(below)
                tile = tile_scopes.get(prefix) if name in TILE_PORTS else None
                for bit, position in var_bits(name, width, select):
                    if tile:
                        matches = [(pin_name(tile, bit), False)]
                    else:
                        matches = bits.get(prefix + "." + bit if prefix else bit, [])
                    for pin, inverted in matches:
                        new = "n%d" % count
                        count += 1
                        declarations.append("$var wire 1 %s %s $end\n" % (new, pin))
                        targets.setdefault(code, []).append((position, new, inverted))
                        widths[code] = width
            elif words[0] == "$enddefinitions":
                target.writelines(preamble)
                target.write("$scope module %s $end\n" % top)
                target.writelines(declarations)
                target.write("$upscope $end\n$enddefinitions $end\n")
                break
            elif not path:
                preamble.append(line)

        # value changes, split into the matched bits
        previous = {}
        for line in source:
            head = line[0]
            if head == "#":
                target.write(line)
                continue
            if head == "b":
                value, code = line[1:].split()
            elif head in "01xzXZ":
                value, code = head, line[1:].strip()
            else:
                continue
            if code in passed:
                target.write(line)
            matched = targets.get(code)
            if not matched:
                continue
            width = widths[code]
            if len(value) < width:
                value = ("x" if value[0] in "xX" else "0") * (width - len(value)) + value
            old = previous.get(code)
            for position, new, inverted in matched:
                bit = value[position]
                if old is None or old[position] != bit:
                    target.write("%s%s\n" % (INVERT.get(bit, bit) if inverted else bit, new))
            previous[code] = value

    print("vcd: %d netlist pins named from %d rtl variables, %d top ports" %
          (count, len(targets), len(passed)))
    if count == 0:
        sys.exit("vcd: no netlist pin matched under %s" % args.scope)


if __name__ == "__main__":
    main()
