#!/usr/bin/env python3
import argparse
import array
import collections
import gzip
import json
import re
import sys
from pathlib import Path

# Clock and reset, which the block timing treats apart
SKIPPED_PORTS = ("clk_i", "rst_ni")

SEQ, TIE, BUF, INV, LOGIC = range(5)

CONST0, CONST1, CONSTX = range(3)


class ParseError(Exception):
    pass


# LIBERTY
GROUP = re.compile(r'^\s*(\w+)\s*\(\s*"?([^")]*?)"?\s*\)\s*\{')
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
SEQ_GROUPS = {"ff", "latch", "ff_bank", "latch_bank", "statetable", "memory"}


def read_liberty(path, cells):
    opener = gzip.open if path.endswith(".gz") else open
    depth = 0
    cell = pin = None
    cell_depth = pin_depth = 0
    in_comment = False
    with opener(path, "rt") as handle:
        for line in handle:
            if in_comment:
                end = line.find("*/")
                if end < 0:
                    continue
                line = line[end + 2 :]
                in_comment = False
            line = re.sub(r"/\*.*?\*/", "", line)
            start = line.find("/*")
            if start >= 0:
                line = line[:start]
                in_comment = True

            match = GROUP.match(line)
            if match:
                group, name = match.group(1), match.group(2)
                if group == "cell":
                    cell = {"pins": {}, "seq": False}
                    cells[name] = cell
                    cell_depth = depth + 1
                elif cell is not None and group in ("pin", "bus"):
                    base = name.split("[")[0]
                    pin = cell["pins"].setdefault(base, {"direction": None, "clock": False, "function": None})
                    pin_depth = depth + 1
                elif cell is not None and group in SEQ_GROUPS:
                    cell["seq"] = True
            elif pin is not None and depth == pin_depth:
                match = ATTRIBUTE.match(line)
                if match:
                    key, value = match.group(1), match.group(2).strip()
                    if key == "direction":
                        pin["direction"] = value
                    elif key == "clock" and value == "true":
                        pin["clock"] = True
                    elif key == "function":
                        pin["function"] = value

            depth += line.count("{") - line.count("}")
            if pin is not None and depth < pin_depth:
                pin = None
            if cell is not None and depth < cell_depth:
                cell = None


def bare(function):
    function = function.replace(" ", "")
    while function.startswith("(") and function.endswith(")"):
        function = function[1:-1]
    return function


def classify_cells(cells):
    kinds = {}
    for name, cell in cells.items():
        pins = cell["pins"]
        inputs = [pin for pin, info in pins.items() if info["direction"] == "input"]
        outputs = [pin for pin, info in pins.items() if info["direction"] == "output"]
        clocks = {pin for pin in inputs if pins[pin]["clock"]}
        if cell["seq"] or clocks or name.startswith("fake"):
            kind = SEQ
        elif not inputs and len(outputs) == 1:
            kind = TIE
        elif len(inputs) == 1 and len(outputs) == 1 and pins[outputs[0]]["function"]:
            function = bare(pins[outputs[0]]["function"])
            if function == inputs[0]:
                kind = BUF
            elif function in ("!" + inputs[0], inputs[0] + "'"):
                kind = INV
            else:
                kind = LOGIC
        else:
            kind = LOGIC
        kinds[name] = (kind, set(inputs) - clocks, clocks, set(outputs))
    return kinds


# NETLIST
NAME = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
BLANK = re.compile(r"^\s*$")
COMMENT = re.compile(r"^\s*/\*.*\*/\s*$")
ATTRIBUTE_LINE = re.compile(r"^\s*\(\*.*\*\)\s*$")
MODULE = re.compile(rf"^module\s+({NAME})\s*\((.*)\);\s*$")
DECLARATION = re.compile(
    rf"^\s*(input|output|inout|wire)\s+(?:signed\s+)?(?:\[(-?\d+):(-?\d+)\]\s+)?({NAME})\s*;\s*$"
)
ASSIGN = re.compile(r"^\s*assign\s+(.*);\s*$")
INSTANCE = re.compile(rf"^\s*({NAME})\s+({NAME})\s*\(\s*$")
PARAMETERS = re.compile(rf"^\s*({NAME})\s+#\(\s*$")
PARAMETERS_END = re.compile(rf"^\s*\)\s+({NAME})\s*\(\s*$")
CONNECTION = re.compile(rf"^\s*\.({NAME})\((.*)\),?\s*$")
INSTANCE_END = re.compile(r"^\s*\);\s*$")
ENDMODULE = re.compile(r"^endmodule\s*$")
SIMPLE = re.compile(r"^(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*(?:\[(\d+)\])?\s*$")
TOKEN = re.compile(r"\s*(\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bB][01xXzZ_?]+|\d+|[\[\]:{},=])")


def unescape(name):
    return name[1:] if name.startswith("\\") else name


class Module:
    def __init__(self, name, path):
        self.name = name
        self.path = path
        self.port_order = []
        self.ports = {}  # name -> (direction, msb, lsb)
        self.wires = {}  # name -> (msb, lsb, first id), scalars have msb None
        self.parent = array.array("i", [CONST0, CONST1, CONSTX])
        self.cells = []  # (type, name, [(pin, ids)])

    def declare(self, name, msb, lsb):
        if name in self.wires:
            return
        width = 1 if msb is None else abs(msb - lsb) + 1
        self.wires[name] = (msb, lsb, len(self.parent))
        self.parent.extend(range(len(self.parent), len(self.parent) + width))

    def bits(self, name, index=None):
        """Net ids of a wire, msb first as written."""
        if name not in self.wires:
            raise ParseError(f"{self.path}: undeclared net {name}")
        msb, lsb, first = self.wires[name]
        if msb is None:
            if index is not None:
                raise ParseError(f"{self.path}: select on scalar {name}")
            return [first]
        if index is None:
            index = (msb, lsb)
        high, low = index
        step = -1 if high >= low else 1
        ids = []
        for position in range(high, low + step, step):
            if not min(msb, lsb) <= position <= max(msb, lsb):
                raise ParseError(f"{self.path}: {name}[{position}] out of range")
            ids.append(first + (msb - position if msb >= lsb else position - msb))
        return ids

    def find(self, node):
        parent = self.parent
        root = node
        while parent[root] != root:
            root = parent[root]
        while parent[node] != root:
            parent[node], node = root, parent[node]
        return root

    def union(self, left, right):
        left, right = self.find(left), self.find(right)
        if left == right:
            return
        # Constants stay roots, so a net tied to one resolves to it.
        if left <= CONSTX:
            self.parent[right] = left
        else:
            self.parent[left] = right


def parse_expression(module, text, lineno):
    match = SIMPLE.match(text)
    if match:
        index = match.group(2)
        if index is None:
            return module.bits(unescape(match.group(1)))
        return module.bits(unescape(match.group(1)), (int(index), int(index)))
    if not text.strip():
        return []
    tokens = []
    position = 0
    text = text.rstrip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise ParseError(f"{module.path}:{lineno}: unparsed expression: {text}")
        tokens.append(match.group(1))
        position = match.end()
    tokens.append(None)
    index = 0

    def term():
        nonlocal index
        token = tokens[index]
        index += 1
        if token == "{":
            ids = []
            while True:
                ids.extend(term())
                token = tokens[index]
                index += 1
                if token == "}":
                    return ids
                if token != ",":
                    raise ParseError(f"{module.path}:{lineno}: unparsed concatenation: {text}")
        if token is None:
            raise ParseError(f"{module.path}:{lineno}: unparsed expression: {text}")
        if token[0].isdigit():
            width, digits = token.split("'")
            digits = digits[1:].replace("_", "").lower()
            if "'" not in token or len(digits) > int(width):
                raise ParseError(f"{module.path}:{lineno}: unparsed constant: {token}")
            digits = digits.rjust(int(width), "0")
            return [CONST0 if bit == "0" else CONST1 if bit == "1" else CONSTX for bit in digits]
        name = unescape(token)
        if tokens[index] == "[":
            high = int(tokens[index + 1])
            if tokens[index + 2] == ":":
                low = int(tokens[index + 3])
                closing = index + 4
            else:
                low = high
                closing = index + 2
            if tokens[closing] != "]":
                raise ParseError(f"{module.path}:{lineno}: unparsed select: {text}")
            index = closing + 1
            return module.bits(name, (high, low))
        return module.bits(name)

    ids = term()
    if tokens[index] is not None:
        raise ParseError(f"{module.path}:{lineno}: unparsed expression: {text}")
    return ids


def parse_netlist(path):
    """The single module of a Yosys netlist, written by write_verilog."""
    if not Path(path).is_file():
        raise ParseError(f"missing netlist {path}")
    module = None
    modules = []
    instance = None
    in_parameters = False
    header = ""
    with open(path) as handle:
        for lineno, line in enumerate(handle, 1):
            if BLANK.match(line) or COMMENT.match(line) or ATTRIBUTE_LINE.match(line):
                continue

            if in_parameters:
                match = PARAMETERS_END.match(line)
                if match:
                    instance = (instance, unescape(match.group(1)), [])
                    in_parameters = False
                elif not CONNECTION.match(line):
                    raise ParseError(f"{path}:{lineno}: unparsed line: {line.rstrip()}")
                continue

            if instance is not None:
                match = CONNECTION.match(line)
                if match:
                    pin = sys.intern(unescape(match.group(1)))
                    instance[2].append((pin, tuple(parse_expression(module, match.group(2), lineno))))
                    continue
                if INSTANCE_END.match(line):
                    module.cells.append(instance)
                    instance = None
                    continue
                raise ParseError(f"{path}:{lineno}: unparsed line: {line.rstrip()}")

            if module is None:
                # Yosys wraps a long port list.
                header = header + line.rstrip("\n") if header else line.rstrip("\n")
                if header.startswith("module") and not header.rstrip().endswith(");"):
                    continue
                match = MODULE.match(header)
                header = ""
                if not match:
                    raise ParseError(f"{path}:{lineno}: unparsed line: {line.rstrip()}")
                module = Module(unescape(match.group(1)), path)
                module.port_order = [unescape(port.strip()) for port in match.group(2).split(",") if port.strip()]
                continue

            match = DECLARATION.match(line)
            if match:
                kind, name = match.group(1), unescape(match.group(4))
                msb = None if match.group(2) is None else int(match.group(2))
                lsb = None if match.group(3) is None else int(match.group(3))
                module.declare(name, msb, lsb)
                if kind != "wire":
                    module.ports[name] = (kind, msb, lsb)
                continue

            match = ASSIGN.match(line)
            if match:
                left, equals, right = match.group(1).partition(" = ")
                if not equals:
                    raise ParseError(f"{path}:{lineno}: unparsed assignment: {line.rstrip()}")
                left = parse_expression(module, left, lineno)
                right = parse_expression(module, right, lineno)
                if len(left) != len(right):
                    raise ParseError(f"{path}:{lineno}: assignment widths differ")
                for target, source in zip(left, right):
                    module.union(target, source)
                continue

            match = INSTANCE.match(line)
            if match:
                instance = (sys.intern(unescape(match.group(1))), unescape(match.group(2)), [])
                continue

            match = PARAMETERS.match(line)
            if match:
                instance = unescape(match.group(1))
                in_parameters = True
                continue

            if ENDMODULE.match(line):
                missing = [port for port in module.port_order if port not in module.ports]
                if missing:
                    raise ParseError(f"{path}: undeclared ports {', '.join(missing)}")
                modules.append(module)
                module = None
                continue

            raise ParseError(f"{path}:{lineno}: unparsed line: {line.rstrip()}")

    if module is not None or instance is not None or len(modules) != 1:
        raise ParseError(f"{path}: expected exactly one complete module")
    return modules[0]


def port_bits(module, name):
    """(bit name, net id) of a port, in the order of its declaration."""
    direction, msb, lsb = module.ports[name]
    if msb is None:
        return [(name, module.bits(name)[0])]
    step = -1 if msb >= lsb else 1
    ids = module.bits(name)
    return [(f"{name}[{index}]", net) for index, net in zip(range(msb, lsb + step, step), ids)]


# UNIT PORTS
def analyse_unit(module, kinds):
    find = module.find
    cells = []
    driver = {}
    for type_name, name, connections in module.cells:
        if type_name not in kinds:
            raise ParseError(f"{module.path}: cell {name} of unknown type {type_name}")
        kind, inputs, clocks, outputs = kinds[type_name]
        ins = []
        outs = []
        for pin, ids in connections:
            if pin in outputs:
                outs.extend(find(net) for net in ids)
            elif pin in inputs:
                ins.extend(find(net) for net in ids)
            elif pin not in clocks:
                raise ParseError(f"{module.path}: cell {name} has no pin {pin} in {type_name}")
        index = len(cells)
        cells.append((kind, tuple(ins)))
        for net in outs:
            if net > CONSTX:
                driver[net] = index

    inputs = {}
    outputs = {}
    for port in module.port_order:
        direction = module.ports[port][0]
        if direction == "inout":
            raise ParseError(f"{module.path}: inout port {port}")
        bits = [(bit, find(net)) for bit, net in port_bits(module, port)]
        (inputs if direction == "input" else outputs)[port] = bits

    input_of = {}
    for port, bits in inputs.items():
        for bit, net in bits:
            input_of[net] = (port, bit)
            driver[net] = -1

    # Input bits and their copies through buffers and inverters
    copies = collections.defaultdict(list)
    for index, (kind, ins) in enumerate(cells):
        if kind in (BUF, INV):
            copies[ins[0]].append(index)
    outputs_of_cell = collections.defaultdict(list)
    for net, index in driver.items():
        if index >= 0 and cells[index][0] in (BUF, INV):
            outputs_of_cell[index].append(net)
    alias = {}
    for net, origin in input_of.items():
        stack = [net]
        while stack:
            current = stack.pop()
            if current in alias:
                continue
            alias[current] = origin
            for index in copies.get(current, ()):
                stack.extend(outputs_of_cell[index])

    # INPUT USE
    use = {}
    for kind, ins in cells:
        if kind in (BUF, INV):
            continue
        for net in ins:
            origin = alias.get(net)
            if origin is None:
                continue
            if kind == SEQ:
                use.setdefault(origin, "register")
            else:
                use[origin] = "logic"
    output_nets = {net for bits in outputs.values() for _, net in bits}
    for net in output_nets:
        origin = alias.get(net)
        if origin is not None:
            use[origin] = "logic"

    input_report = {}
    for port, bits in inputs.items():
        if port not in SKIPPED_PORTS:
            input_report[port] = {bit: use.get((port, bit), "unused") for bit, _ in bits}

    # OUTPUT SOURCES
    def source(net):
        while True:
            if net <= CONSTX:
                return "constant", None
            index = driver.get(net)
            if index is None:
                raise ParseError(f"{module.path}: undriven net behind output {port}")
            if index < 0:
                return "input", None
            kind, ins = cells[index]
            if kind == SEQ:
                return "register", None
            if kind == TIE:
                return "constant", None
            if kind == LOGIC:
                return "logic", index
            net = ins[0]

    output_report = {}
    cones = {}
    for port, bits in outputs.items():
        classes = {}
        starts = []
        for bit, net in bits:
            kind, index = source(net)
            classes[bit] = "input " + alias[net][0] if kind == "input" else kind
            if index is not None:
                starts.append(index)
        output_report[port] = classes

        # Inputs in the fan-in of the unregistered bits
        reached = set()
        for bit, net in bits:
            if net in alias:
                reached.add(alias[net][0])
        seen = set()
        stack = starts
        while stack:
            index = stack.pop()
            if index in seen:
                continue
            seen.add(index)
            for net in cells[index][1]:
                if net in input_of:
                    reached.add(input_of[net][0])
                    continue
                previous = driver.get(net)
                if previous is not None and previous >= 0 and cells[previous][0] not in (SEQ, TIE):
                    stack.append(previous)
        cones[port] = sorted(reached)

    return {
        "module": module.name,
        "cells": len(cells),
        "inputs": input_report,
        "outputs": output_report,
        "cones": cones,
    }


# TOP-LEVEL CONNECTIONS
def analyse_glue(glue, units, unit_modules, kinds):
    find = glue.find
    loads = collections.defaultdict(list)
    instance_outputs = []
    glue_cells = []
    for type_name, name, connections in glue.cells:
        if type_name in unit_modules:
            module = unit_modules[type_name]
            for pin, ids in connections:
                if pin not in module.ports:
                    raise ParseError(f"{glue.path}: {name} has no port {pin} in {type_name}")
                if pin in SKIPPED_PORTS or not ids:
                    continue
                bits = port_bits(module, pin)
                if len(bits) != len(ids):
                    raise ParseError(f"{glue.path}: {name}.{pin} connects {len(ids)} of {len(bits)} bits")
                direction = module.ports[pin][0]
                for (bit, _), net in zip(bits, ids):
                    net = find(net)
                    if direction == "input":
                        loads[net].append(("unit", type_name, name, pin, bit))
                    else:
                        instance_outputs.append((type_name, name, pin, bit, net))
            continue
        if type_name not in kinds:
            raise ParseError(f"{glue.path}: cell {name} of unknown type {type_name}")
        kind, inputs, clocks, outputs = kinds[type_name]
        outs = []
        ins = []
        for pin, ids in connections:
            if pin in outputs:
                outs.extend(find(net) for net in ids)
            elif pin in inputs:
                ins.extend(find(net) for net in ids)
            elif pin not in clocks:
                raise ParseError(f"{glue.path}: cell {name} has no pin {pin} in {type_name}")
        index = len(glue_cells)
        glue_cells.append((kind, outs))
        for net in ins:
            loads[net].append(("cell", index))

    for port in glue.port_order:
        direction = glue.ports[port][0]
        for bit, net in port_bits(glue, port):
            if direction == "output":
                loads[find(net)].append(("port", bit))
    top_inputs = [
        (bit, find(net))
        for port in glue.port_order
        if glue.ports[port][0] == "input" and port not in SKIPPED_PORTS
        for bit, net in port_bits(glue, port)
    ]

    def reach(net):
        """Unit inputs and block outputs that a net reaches through glue logic."""
        found = []
        stack = [(net, False)]
        seen = set()
        while stack:
            current, through_logic = stack.pop()
            if current in seen:
                continue
            seen.add(current)
            for load in loads.get(current, ()):
                if load[0] == "cell":
                    kind, outs = glue_cells[load[1]]
                    if kind == SEQ:
                        continue
                    stack.extend((out, through_logic or kind == LOGIC) for out in outs)
                else:
                    found.append((load, through_logic))
        return found

    pairs = {}

    def add(key, source, target, through_logic, pin):
        entry = pairs.setdefault(
            key, {"bits": 0, "sources": set(), "targets": set(), "glue_logic": False, "pins": []}
        )
        entry["bits"] += 1
        entry["sources"].add(source)
        entry["targets"].add(target)
        entry["glue_logic"] |= through_logic
        entry["pins"].append(pin)

    for type_name, name, pin, bit, net in instance_outputs:
        kind = units[type_name]["outputs"][pin][bit]
        if kind in ("register", "constant"):
            continue
        for load, through_logic in reach(net):
            if load[0] == "port":
                add((type_name, pin, "block", load[1].split("[")[0]), name, "", through_logic, ("port", load[1]))
                continue
            _, target_type, target, target_pin, target_bit = load
            if units[target_type]["inputs"][target_pin][target_bit] != "logic":
                continue
            add((type_name, pin, target_type, target_pin), name, target, through_logic,
                ("pin", f"{target}/{target_bit}"))

    for bit, net in top_inputs:
        for load, through_logic in reach(net):
            if load[0] == "port":
                add(("block", bit.split("[")[0], "block", load[1].split("[")[0]), "", "", through_logic,
                    ("port", load[1]))
                continue
            _, target_type, target, target_pin, target_bit = load
            if units[target_type]["inputs"][target_pin][target_bit] != "logic":
                continue
            add(("block", bit.split("[")[0], target_type, target_pin), "", target, through_logic,
                ("pin", f"{target}/{target_bit}"))

    rows = []
    for key in sorted(pairs, key=lambda key: (key[0] == "block" or key[2] == "block", key)):
        entry = pairs[key]
        rows.append({
            "from_unit": key[0],
            "from_port": key[1],
            "to_unit": key[2],
            "to_port": key[3],
            "bits": entry["bits"],
            "from_instances": sorted(entry["sources"] - {""}),
            "to_instances": sorted(entry["targets"] - {""}),
            "glue_logic": entry["glue_logic"],
            "pins": entry["pins"],
        })
    return rows


def find_paths(args):
    library = {}
    for path in args.liberty:
        read_liberty(path, library)
    kinds = classify_cells(library)

    unit_modules = {}
    units = {}
    for path in args.netlist:
        module = parse_netlist(path)
        if module.name in unit_modules:
            raise ParseError(f"{path}: second netlist of {module.name}")
        unit_modules[module.name] = module
        units[module.name] = analyse_unit(module, kinds)
        # The gates are not needed again, only the ports.
        module.cells = []
        module.wires = {name: module.wires[name] for name in module.ports}

    glue = parse_netlist(args.glue)
    instantiated = {type_name for type_name, _, _ in glue.cells if type_name in unit_modules}
    missing = sorted(set(unit_modules) - instantiated)
    if missing:
        raise ParseError(f"{args.glue}: no instance of {', '.join(missing)}")
    pairs = analyse_glue(glue, units, unit_modules, kinds)

    with open(args.pins, "w") as handle:
        for number, row in enumerate(pairs):
            for kind, name in row["pins"]:
                handle.write(f"{number}\t{kind}\t{name}\n")
    with open(args.data, "w") as handle:
        json.dump({"units": units, "pairs": pairs}, handle)


# REPORT
def ranges(classes, wanted):
    """Bit ranges of a port whose class is in wanted, as [15:8], or all."""
    names = [bit for bit, kind in classes.items() if kind in wanted]
    if len(names) == len(classes):
        return "all"
    indices = sorted((int(name.rsplit("[", 1)[1][:-1]) for name in names), reverse=True)
    spans = []
    for index in indices:
        if spans and spans[-1][1] == index + 1:
            spans[-1][1] = index
        else:
            spans.append([index, index])
    return ",".join(f"[{high}]" if high == low else f"[{high}:{low}]" for high, low in spans)


def read_delays(path):
    if not Path(path).is_file():
        return None
    delays = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split("\t")
        if fields[1:] == ["none"]:
            delays[int(fields[0])] = None
        elif len(fields) == 6:
            delays[int(fields[0])] = [float(field) for field in fields[1:4]] + fields[4:]
        else:
            raise ParseError(f"{path}: unparsed line: {line}")
    return delays


def short(name):
    return name.removeprefix("ywm_")


def unregistered(kind):
    return kind not in ("register", "constant")


def report(args):
    if not Path(args.data).is_file():
        raise ParseError(f"missing {args.data}")
    data = json.loads(Path(args.data).read_text())
    delays = read_delays(args.delays)

    lines = [
        "UNIT PORTS WITHOUT A REGISTER",
        "",
        "Outputs not driven from a register through buffers or inverters alone, and",
        "inputs that meet logic before a register, in the synthesized unit netlists.",
        f"{' and '.join(SKIPPED_PORTS)} are left out.",
        "",
        f"{'unit':<10} {'output':<20} {'bits':>6}  {'unregistered':<16} inputs in its fan-in",
    ]
    for name, unit in data["units"].items():
        for port, classes in unit["outputs"].items():
            kinds = {kind for kind in classes.values() if unregistered(kind)}
            if kinds:
                cone = ", ".join(unit["cones"][port]) or "none"
                lines.append(f"{short(name):<10} {port:<20} {len(classes):>6}  {ranges(classes, kinds):<16} {cone}")
    lines += ["", f"{'unit':<10} {'input':<20} {'bits':>6}  into logic"]
    for name, unit in data["units"].items():
        for port, classes in unit["inputs"].items():
            if "logic" in classes.values():
                lines.append(f"{short(name):<10} {port:<20} {len(classes):>6}  {ranges(classes, {'logic'})}")

    lines += [
        "",
        "UNIT-BOUNDARY PATHS WITHOUT A REGISTER",
        "",
        "An unregistered output of one unit that drives an input of another that",
        "meets logic before a register, and the same at the block ports. glue says",
        "whether the top level adds logic between them. Timing is of the worst bit at",
        "the setup corner: arrival where it enters the receiving unit, the rest of the",
        "period that the receiving unit takes to its register with setup, and slack,",
        "in ps, with the startpoint and the receiving pin below. The architecture",
        "notes (Unit boundaries) give the reason why each unit output has logic",
        "after its register or none.",
    ]
    failed = delays is None
    header = (f"{'from':<6} {'port':<18} {'to':<9} {'port':<18} {'bits':>6} {'inst':>4} {'glue':<5} "
              f"{'arrival':>7} {'rest':>7} {'slack':>7}")
    for block in (False, True):
        lines += ["", header]
        rows = [(number, row) for number, row in enumerate(data["pairs"])
                if ("block" in (row["from_unit"], row["to_unit"])) == block]
        if not rows:
            lines.append("none")
        for number, row in rows:
            instances = max(len(row["from_instances"]), len(row["to_instances"]), 1)
            line = (f"{short(row['from_unit']):<6} {row['from_port']:<18} {short(row['to_unit']):<9} "
                    f"{row['to_port']:<18} {row['bits']:>6} {instances:>4} "
                    f"{'logic' if row['glue_logic'] else 'wire':<5}")
            timing = None if delays is None else delays.get(number, "missing")
            if timing == "missing" or delays is None:
                lines.append(f"{line} {'not timed':>23}")
                failed = True
            elif timing is None:
                lines.append(f"{line} {'unconstrained':>23}")
            else:
                slack, arrival, rest, start, load = timing
                lines.append(f"{line} {arrival:>7.1f} {rest:>7.1f} {slack:>7.1f}")
                lines.append(f"{'':<8}{start} -> {load}")

    crossings = [row for row in data["pairs"] if "block" not in (row["from_unit"], row["to_unit"])]
    lines += ["", f"unit-boundary paths: {len(crossings)} port pairs, {sum(row['bits'] for row in crossings)} bits"]
    if delays is None:
        lines.append(f"no block timing of the crossings in {args.delays}")
    print("\n".join(lines + [""]))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    find = commands.add_parser("find")
    find.add_argument("--glue", required=True)
    find.add_argument("--netlist", action="append", required=True)
    find.add_argument("--liberty", nargs="+", required=True)
    find.add_argument("--data", required=True)
    find.add_argument("--pins", required=True)
    show = commands.add_parser("report")
    show.add_argument("--data", required=True)
    show.add_argument("--delays", required=True)
    args = parser.parse_args()
    try:
        if args.command == "find":
            find_paths(args)
            return 0
        return report(args)
    except (ParseError, OSError) as error:
        print(f"boundary_paths: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
