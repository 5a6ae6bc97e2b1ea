#!/usr/bin/env python3
"""Rename the nets of a netlist simulation VCD to the cell pins that drive them.

OpenSTA matches VCD variables to pins, not to nets, and carries the activity
of a driver pin to the loads of its net. Every single-bit net of the
simulation view is renamed to its driver pin in the analysis view, and the
top ports are kept. Only the header is rewritten, the value changes are
copied as they are.
"""

import argparse
import json
import os
import re
import shutil
import sys

VAR = re.compile(r"^\s*\$var\s+(\S+)\s+(\d+)\s+(\S+)\s+(.*?)\s*\$end\s*$")
STATE_CELL = re.compile(r"^(DFF|DHL|DLL|ICG|SDF|fakeregfile)")


def sta_name(name):
    out = []
    for ch in name:
        if ch in "[]/\\":
            out.append("\\")
        out.append(ch)
    return "".join(out)


def load_netlist(path, top):
    # the json of the whole design is large, so the map is kept next to it
    cache = path + ".map"
    if os.path.exists(cache):
        with open(cache) as handle:
            ports = set(handle.readline().split())
            drivers = {}
            for line in handle:
                name, pin = line.rstrip("\n").split("\t")
                drivers[name] = pin
        return ports, drivers

    with open(path) as handle:
        module = json.load(handle)["modules"][top]

    drivers = {}
    for cell_name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) != "output":
                continue
            for index, bit in enumerate(bits):
                if isinstance(bit, int):
                    pin = port if len(bits) == 1 else "%s[%d]" % (port, index)
                    drivers[bit] = "%s/%s" % (sta_name(cell_name), pin)

    bits_by_name = {}
    for name, net in module["netnames"].items():
        bits = net["bits"]
        if len(bits) == 1:
            bits_by_name[name] = bits[0]
        offset = net.get("offset", 0)
        for index, bit in enumerate(bits):
            number = offset + (len(bits) - 1 - index if net.get("upto") else index)
            bits_by_name["%s[%d]" % (name, number)] = bit

    ports = set(module["ports"])
    del module
    by_name = {}
    for name, bit in bits_by_name.items():
        if bit in drivers:
            by_name[name] = drivers[bit]
    partial = cache + ".part%d" % os.getpid()
    with open(partial, "w") as handle:
        handle.write(" ".join(sorted(ports)) + "\n")
        for name, pin in by_name.items():
            handle.write("%s\t%s\n" % (name, pin))
    os.replace(partial, cache)
    return ports, by_name


def write_state_nets(path, top, target):
    with open(path) as handle:
        module = json.load(handle)["modules"][top]

    state_bits = set()
    for cell in module["cells"].values():
        if not STATE_CELL.match(cell["type"]):
            continue
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) == "output":
                state_bits.update(bit for bit in bits if isinstance(bit, int))

    # names as the split simulation view declares them
    names = []
    for name, net in module["netnames"].items():
        bits = net["bits"]
        if len(bits) == 1:
            if bits[0] in state_bits:
                names.append(name)
            continue
        offset = net.get("offset", 0)
        for index, bit in enumerate(bits):
            if bit in state_bits:
                number = offset + (len(bits) - 1 - index if net.get("upto") else index)
                names.append("%s[%d]" % (name, number))
    with open(target, "w") as handle:
        handle.write("\n".join(sorted(names)) + "\n")
    print("state nets: %d bits driven by %d state bits" % (len(names), len(state_bits)))


def rewrite(source, target, scope, top, ports, drivers):
    lines = []
    annotated = set()
    unmatched = 0
    path = []
    with open(source, "r", encoding="latin-1", newline="") as vcd, \
            open(target, "w", encoding="latin-1", newline="") as out:
        for line in vcd:
            stripped = line.strip()
            if stripped.startswith("$scope"):
                path.append(stripped.split()[2])
                continue
            if stripped.startswith("$upscope"):
                path.pop()
                continue
            if stripped.startswith("$var"):
                match = VAR.match(line)
                if not match or path != scope:
                    continue
                kind, width, code, name = match.groups()
                parts = name.split()
                base = parts[0][1:] if parts[0].startswith("\\") else parts[0]
                if base in ports:
                    lines.append("$var %s %s %s %s $end\n" % (kind, width, code, name))
                    continue
                if width != "1":
                    unmatched += 1
                    continue
                if len(parts) == 2:
                    base += parts[1]
                pin = drivers.get(base)
                if pin is None:
                    unmatched += 1
                    continue
                if pin not in annotated:
                    annotated.add(pin)
                    lines.append("$var %s 1 %s %s $end\n" % (kind, code, pin))
                continue
            if stripped.startswith("$enddefinitions"):
                out.write("$scope module %s $end\n" % top)
                out.writelines(lines)
                out.write("$upscope $end\n")
                out.write(line)
                shutil.copyfileobj(vcd, out, 1 << 24)
                break
            out.write(line)
    return len(annotated), unmatched


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("source", nargs="?", help="without it, only the map is written")
    parser.add_argument("target", nargs="?")
    parser.add_argument("--netlist", required=True, help="analysis view as yosys json")
    parser.add_argument("--top", default="pzl_demod")
    parser.add_argument("--scope", default="TOP.pzl_demod",
                        help="scope of the top in the source, dot separated")
    parser.add_argument("--state-nets", help="write the nets driven by flops, latches, "
                        "clock gates and tiles to this file and stop")
    args = parser.parse_args()

    if args.state_nets:
        write_state_nets(args.netlist, args.top, args.state_nets)
        return

    ports, drivers = load_netlist(args.netlist, args.top)
    if args.source is None:
        return
    annotated, unmatched = rewrite(args.source, args.target, args.scope.split("."), args.top,
                                   ports, drivers)
    total = len(set(drivers.values()))
    share = 100.0 * annotated / max(total, 1)
    print("vcd: %d of %d driver pins traced (%.1f%%), %d variables without a driver" %
          (annotated, total, share, unmatched))
    if annotated == 0:
        sys.exit("vcd: no driver pin found under %s" % args.scope)


if __name__ == "__main__":
    main()
