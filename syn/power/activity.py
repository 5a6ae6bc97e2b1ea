#!/usr/bin/env python3
"""Activity of every combinational net from the traced state nets, as SAIF."""

import argparse
import collections
import functools
import gzip
import os
import pickle
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import vcd_pins  # noqa: E402

UNITS = ["u_ingress", "u_mf", "u_interp", "u_ted", "u_cpr", "u_demap", "u_ctx"]
PERIOD_PS = 2353
LOW_PS = PERIOD_PS // 2
# identifiers the OpenSTA SAIF reader accepts, which exclude a slash
SAIF_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_$\[\]\\.]*$")
VAR = re.compile(r"^\s*\$var\s+\S+\s+(\d+)\s+(\S+)\s+(\S+)(?:\s+\[(\d+)(?::(\d+))?\])?\s*\$end")


# liberty functions

def tokens_of(text):
    return re.findall(r"[A-Za-z_][A-Za-z0-9_]*|[()!'*&+|^01]", text)


class Function:
    """Liberty boolean expression as python over integers of MASK width."""

    def __init__(self, text):
        self.tokens = tokens_of(text)
        self.position = 0
        self.inputs = set()
        self.code = self.parse_or()
        if self.position != len(self.tokens):
            raise ValueError("cannot parse function %r" % text)

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else None

    def take(self):
        token = self.peek()
        self.position += 1
        return token

    # precedence from low to high: or, and, xor, not
    def parse_or(self):
        code = self.parse_and()
        while self.peek() in ("+", "|"):
            self.take()
            code = "(%s | %s)" % (code, self.parse_and())
        return code

    def parse_and(self):
        code = self.parse_xor()
        while True:
            token = self.peek()
            if token in ("*", "&"):
                self.take()
            elif token is None or token in (")", "+", "|"):
                return code
            code = "(%s & %s)" % (code, self.parse_xor())

    def parse_xor(self):
        code = self.parse_not()
        while self.peek() == "^":
            self.take()
            code = "(%s ^ %s)" % (code, self.parse_not())
        return code

    def parse_not(self):
        token = self.take()
        if token == "!":
            code = "(MASK ^ %s)" % self.parse_not()
        elif token == "(":
            code = self.parse_or()
            if self.take() != ")":
                raise ValueError("unbalanced parentheses")
        elif token == "1":
            code = "MASK"
        elif token == "0":
            code = "0"
        elif token is not None and re.match(r"[A-Za-z_]", token):
            self.inputs.add(token)
            code = "p_" + token
        else:
            raise ValueError("unexpected %r" % token)
        while self.peek() == "'":
            self.take()
            code = "(MASK ^ %s)" % code
        return code


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt", encoding="latin-1")
    return open(path, encoding="latin-1")


def read_liberty(paths):
    """Output functions of combinational cells and the ff groups of flops."""
    cells = {}
    group = re.compile(r"^\s*(cell|pin|ff|latch|statetable)\s*\(\s*\"?([^\")]*)\"?\s*\)")
    attribute = re.compile(r"^\s*(direction|function|next_state|clocked_on|clear|preset)\s*:\s*\"?([^\";]*)\"?")
    for path in paths:
        cell = None
        pin = None
        with open_text(path) as handle:
            for line in handle:
                match = group.match(line)
                if match:
                    kind, name = match.groups()
                    if kind == "cell":
                        cell = cells.setdefault(name.strip(), {"pins": {}, "ff": {}, "state": False})
                    elif kind == "pin":
                        pin = cell["pins"].setdefault(name.strip(), {})
                    else:
                        cell["state"] = True
                        pin = None
                        if kind == "ff":
                            cell["ff"]["variables"] = [part.strip() for part in name.split(",")]
                    continue
                match = attribute.match(line)
                if match and cell is not None:
                    key, value = match.groups()
                    if key in ("next_state", "clocked_on", "clear", "preset"):
                        cell["ff"][key] = value.strip()
                    elif pin is not None:
                        pin[key] = value.strip()
    return cells


@functools.lru_cache(maxsize=None)
def compile_function(text):
    function = Function(text)
    names = sorted(function.inputs)
    arguments = ", ".join(["MASK"] + ["p_" + name for name in names])
    return names, eval("lambda %s: %s" % (arguments, function.code))


# netlist

def prepare(args):
    library = read_liberty(args.liberty)
    with open(args.netlist) as handle:
        module = vcd_pins.json.load(handle)["modules"][args.top]

    ports = {}
    for name, port in module["ports"].items():
        ports[name] = (port["direction"], port["bits"])

    combinational = []
    state = []
    driver_pin = {}
    functions = {}
    unknown = set()
    for name, cell in module["cells"].items():
        kind = cell["type"]
        directions = cell.get("port_directions", {})
        entry = library.get(kind)
        if entry is None:
            unknown.add(kind)
            continue
        connections = {port: bits[0] for port, bits in cell["connections"].items() if len(bits) == 1}
        outputs = {}
        for port, bits in cell["connections"].items():
            if directions.get(port) != "output":
                continue
            for index, bit in enumerate(bits):
                if isinstance(bit, int):
                    pin = port if len(bits) == 1 else "%s[%d]" % (port, index)
                    driver_pin[bit] = "%s/%s" % (vcd_pins.sta_name(name), pin)
                    outputs[pin] = bit
        record = (name, kind, connections, outputs)
        if entry["state"] or vcd_pins.STATE_CELL.match(kind):
            state.append(record)
            continue
        for pin in outputs:
            text = entry["pins"].get(pin, {}).get("function")
            if text is None:
                sys.exit("activity: %s has no function for %s" % (kind, pin))
            functions[(kind, pin)] = text
        combinational.append(record)
    if unknown:
        sys.exit("activity: cells missing from the libraries: %s" % " ".join(sorted(unknown)))

    # combinational cells in order of evaluation
    producer = {}
    for index, (_, _, _, outputs) in enumerate(combinational):
        for bit in outputs.values():
            producer[bit] = index
    consumers = collections.defaultdict(list)
    waiting = []
    for index, (_, _, connections, outputs) in enumerate(combinational):
        count = 0
        for port, bit in connections.items():
            if port in outputs or bit not in producer:
                continue
            consumers[producer[bit]].append(index)
            count += 1
        waiting.append(count)
    order = [index for index, count in enumerate(waiting) if count == 0]
    for index in order:
        for load in consumers[index]:
            waiting[load] -= 1
            if waiting[load] == 0:
                order.append(load)
    if len(order) != len(combinational):
        sys.exit("activity: %d combinational cells sit on a loop" %
                 (len(combinational) - len(order)))
    combinational = [combinational[index] for index in order]

    units = units_of(combinational, state, ports)
    data = {"ports": ports, "combinational": combinational, "state": state,
            "driver_pin": driver_pin, "functions": functions,
            "flops": {kind: entry["ff"] for kind, entry in library.items() if entry["ff"]},
            "state_functions": {(kind, pin): value.get("function")
                                for kind, entry in library.items() if entry["ff"]
                                for pin, value in entry["pins"].items()
                                if value.get("direction") == "output"}}
    with open(args.prepared + ".part", "wb") as handle:
        pickle.dump(data, handle, protocol=pickle.HIGHEST_PROTOCOL)
    os.replace(args.prepared + ".part", args.prepared)
    with open(args.units, "w") as handle:
        for name, unit in units.items():
            handle.write("%s\t%s\n" % (name, unit))
    print("activity: %d combinational and %d state cells, %d driver pins" %
          (len(combinational), len(state), len(driver_pin)))


def unit_of_name(name):
    head = name.split(".", 1)[0]
    return head if head in UNITS else None


def units_of(combinational, state, ports):
    # Technology mapping of the flat netlist gives the logic cells numbered
    # names, so each one is charged to the unit that most of its loads belong to.
    unit_of_bit_loads = collections.defaultdict(collections.Counter)
    for name, _, connections, outputs in state:
        unit = unit_of_name(name) or "top"
        for port, bit in connections.items():
            if port not in outputs:
                unit_of_bit_loads[bit][unit] += 1
    units = {}
    for name, _, connections, outputs in reversed(combinational):
        unit = unit_of_name(name)
        if unit is None:
            votes = collections.Counter()
            for bit in outputs.values():
                votes.update(unit_of_bit_loads.get(bit, {}))
            if not votes:
                continue
            unit = votes.most_common(1)[0][0]
            units[name] = unit
        for port, bit in connections.items():
            if port not in outputs:
                unit_of_bit_loads[bit][unit] += 1

    # logic that only drives output ports, such as the read multiplexer,
    # goes to the unit of its drivers instead
    unit_of_bit = {}
    for name, _, _, outputs in state:
        for bit in outputs.values():
            unit_of_bit[bit] = unit_of_name(name) or "top"
    for name, _, connections, outputs in combinational:
        unit = unit_of_name(name) or units.get(name)
        if unit is None:
            votes = collections.Counter(unit_of_bit[bit] for port, bit in connections.items()
                                        if port not in outputs and bit in unit_of_bit)
            unit = votes.most_common(1)[0][0] if votes else "top"
            units[name] = unit
        for bit in outputs.values():
            unit_of_bit[bit] = unit
    return units


# simulation

def read_vcd(path, window):
    """Values of every traced bit, one integer bit per half cycle."""
    samples = 2 * window
    names = {}
    scalars = {}
    vectors = collections.defaultdict(list)
    start = None
    index = 0
    misplaced = 0
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if line.startswith("$enddefinitions"):
                break
            match = VAR.match(line)
            if match:
                width, code, name, _, _ = match.groups()
                names.setdefault(code, []).append((name, int(width)))
                if width == "1":
                    scalars[code] = ["0", 0, 0]

        # a run of ones is added to the vector when it ends, so that only the
        # vectors are held and not every change
        for line in handle:
            head = line[0]
            if head == "#":
                time = int(line[1:])
                if start is None:
                    start = time
                offset = time - start
                phase = offset % PERIOD_PS
                if phase not in (0, LOW_PS):
                    misplaced += 1
                index = 2 * (offset // PERIOD_PS) + (1 if phase >= LOW_PS else 0)
            elif head in "01xz":
                entry = scalars.get(line[1:].rstrip("\n"))
                if entry is None:
                    continue
                if entry[0] == "1" and index > entry[1]:
                    entry[2] |= ((1 << (index - entry[1])) - 1) << entry[1]
                entry[0] = head
                entry[1] = index
            elif head == "b":
                value, code = line[1:].split()
                vectors[code].append((index, value))
    if misplaced:
        sys.exit("activity: %d time stamps off the clock phases" % misplaced)
    if index >= samples:
        sys.exit("activity: the VCD runs past the window of %d cycles" % window)

    values = {}
    for code, entries in names.items():
        if code in scalars:
            level, begin, vector = scalars[code]
            if level == "1":
                vector |= ((1 << (samples - begin)) - 1) << begin
            for name, _ in entries:
                values[(name, None)] = vector
            continue
        events = vectors.get(code, [])
        for name, width in entries:
            for bit in range(width):
                runs = []
                for sample, text in events:
                    text = text.rjust(width, "0" if text[0] in "01" else text[0])
                    runs.append((sample, text[width - 1 - bit]))
                values[(name, bit)] = to_vector(runs, samples)
    return values, samples


def to_vector(runs, samples):
    vector = 0
    level = "0"
    begin = 0
    for sample, value in runs + [(samples, None)]:
        if sample > begin and level == "1":
            vector |= ((1 << (sample - begin)) - 1) << begin
        if value is None:
            break
        level = value
        begin = sample
    return vector


def evaluate(data, values, samples):
    mask = (1 << samples) - 1
    net = {}
    missing = []

    # sources are the input ports and the outputs of state cells
    for name, (direction, bits) in data["ports"].items():
        if direction != "input":
            continue
        for index, bit in enumerate(bits):
            if not isinstance(bit, int):
                continue
            key = (name, index if len(bits) > 1 else None)
            if key not in values:
                missing.append(name)
                continue
            net[bit] = values[key]
    for name, _, _, outputs in data["state"]:
        for pin, bit in outputs.items():
            key = (data["driver_pin"][bit], None)
            if key not in values:
                missing.append(data["driver_pin"][bit])
                continue
            net[bit] = values[key]
    if missing:
        sys.exit("activity: %d source nets missing from the VCD, first %s" %
                 (len(missing), missing[0]))

    compiled = {}
    for key, text in data["functions"].items():
        compiled[key] = compile_function(text)
    undriven = set()

    def value_of(bit):
        if bit == "1":
            return mask
        if isinstance(bit, int):
            if bit in net:
                return net[bit]
            undriven.add(bit)
        return 0

    for name, kind, connections, outputs in data["combinational"]:
        for pin, bit in outputs.items():
            inputs, function = compiled[(kind, pin)]
            net[bit] = function(mask, *[value_of(connections[port]) for port in inputs])
    return net, mask, undriven


def check_flops(data, net, mask, samples):
    """Count flops whose output after an edge differs from the computed D."""
    checked = 0
    failed = []
    pairs = (1 << (samples - 1)) - 1
    for name, kind, connections, outputs in data["state"]:
        ff = data["flops"].get(kind)
        if not ff or "next_state" not in ff or "clocked_on" not in ff:
            continue

        def signal(text):
            names, function = compile_function(text)
            return function(mask, *[mask if connections[port] == "1" else
                                    net.get(connections[port], 0) for port in names])

        clock = signal(ff["clocked_on"])
        rise = (clock >> 1) & (mask ^ clock) & pairs
        for key in ("clear", "preset"):
            if key in ff:
                active = signal(ff[key])
                rise &= (mask ^ active) & (mask ^ (active >> 1))
        if not rise:
            continue
        following = signal(ff["next_state"])
        for pin, bit in outputs.items():
            text = data["state_functions"].get((kind, pin))
            variables = ff.get("variables", [])
            if text not in variables:
                continue
            state = net[bit] if text == variables[0] else mask ^ net[bit]
            checked += 1
            if rise & ((state >> 1) ^ following):
                failed.append(name)
    return checked, failed


def check_outputs(data, net, values):
    compared = 0
    failed = []
    for name, (direction, bits) in data["ports"].items():
        if direction != "output":
            continue
        for index, bit in enumerate(bits):
            key = (name, index if len(bits) > 1 else None)
            if not isinstance(bit, int) or key not in values or bit not in net:
                continue
            compared += 1
            if net[bit] != values[key]:
                failed.append("%s[%d]" % (name, index))
    return compared, failed


def write_saif(path, data, net, samples, top):
    # the span runs from the first to the last sample, as read_vcd counts it
    pairs = (1 << (samples - 1)) - 1
    odd = int("10" * (samples // 2), 2) & pairs
    even = pairs ^ odd
    duration = (samples // 2 - 1) * PERIOD_PS + LOW_PS
    written = 0
    skipped = 0
    total_toggles = 0
    with open(path, "w") as handle:
        handle.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n')
        handle.write('(DESIGN "%s")\n(DIVIDER / )\n(TIMESCALE 1 ps)\n(DURATION %d)\n' %
                     (top, duration))
        handle.write("(INSTANCE %s\n" % top)
        for name, kind, connections, outputs in data["combinational"]:
            instance = vcd_pins.sta_name(name)
            if not SAIF_NAME.match(instance):
                skipped += len(outputs)
                continue
            lines = []
            for pin, bit in outputs.items():
                vector = net[bit]
                high = (vector & even).bit_count() * LOW_PS + \
                    (vector & odd).bit_count() * (PERIOD_PS - LOW_PS)
                toggles = ((vector ^ (vector >> 1)) & pairs).bit_count()
                total_toggles += toggles
                lines.append("  (%s (T0 %d) (T1 %d) (TC %d))\n" %
                             (pin, duration - high, high, toggles))
            if lines:
                handle.write("(INSTANCE %s\n (NET\n" % instance)
                handle.writelines(lines)
                handle.write(" )\n)\n")
                written += len(lines)
        handle.write(")\n)\n")
    return written, skipped, total_toggles


def simulate(args):
    with open(args.prepared, "rb") as handle:
        data = pickle.load(handle)
    values, samples = read_vcd(args.vcd, args.window)
    net, mask, undriven = evaluate(data, values, samples)
    checked, failed = check_flops(data, net, mask, samples)
    compared, wrong = check_outputs(data, net, values)
    written, skipped, toggles = write_saif(args.saif, data, net, samples, args.top)
    print("activity: %d toggles on the combinational outputs in the window" % toggles)
    print("activity: %d combinational driver pins written, %d left out because the SAIF "
          "reader cannot take their names, %d undriven nets read as 0" %
          (written, skipped, len(undriven)))
    print("activity: %d flop outputs checked against the computed D, %d differ" %
          (checked, len(failed)))
    print("activity: %d output port bits driven by logic compared, %d differ" %
          (compared, len(wrong)))
    if failed or wrong:
        sys.exit("activity: computed logic disagrees with the simulation, first %s" %
                 (failed + wrong)[0])
    if checked == 0:
        sys.exit("activity: no flop was clocked in the window")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", help="analysis view as yosys json")
    parser.add_argument("--top", default="pzl_demod")
    parser.add_argument("--liberty", nargs="*", default=[])
    parser.add_argument("--prepared", required=True, help="pickled netlist and functions")
    parser.add_argument("--units", help="write the unit of every numbered cell here")
    parser.add_argument("--vcd", help="VCD of the state nets renamed to driver pins")
    parser.add_argument("--window", type=int)
    parser.add_argument("--saif")
    args = parser.parse_args()
    if args.netlist:
        prepare(args)
    if args.vcd:
        simulate(args)


if __name__ == "__main__":
    main()
