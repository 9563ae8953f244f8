import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

# UNITS
# Each unit with the parameters that ywm_top sets on it. A synthesized unit
# has no parameters left, so its netlist is given these as unused ones and
# stops the run if an instance sets another value.
UNITS = {
    "ywm_cmd": {"Rows": 8, "Cols": 8, "EnSparse": 1, "EnFp4": 1, "EnFp8Out": 1},
    "ywm_bar": {},
    "ywm_tdma": {},
    "ywm_tmem": {},
    "ywm_seq": {"EnSparse": 1, "EnFp4": 1},
    "ywm_opc": {"EnSparse": 1, "EnFp4": 1},
    "ywm_dot_unit": {"EnSparse": 1, "EnFp4": 1},
    "ywm_acc": {},
    "ywm_epi": {"EnFp8Out": 1},
}
DOT_INSTANCES = 64

# Icarus Verilog 13 with the ASAP7 RVT cell models, per cell of a synthesized netlist,
# measured on every unit: compile 9.4 to 12.4 KiB and run 3.2 to 4.7 KiB. The larger
# figures are used.
COMPILE_KIB_PER_CELL = 12.4
RUN_KIB_PER_CELL = 4.7

CELL = re.compile(r"^\s+[A-Za-z0-9_]+_ASAP7_75t_R\s")
MACRO = re.compile(r"^\s+(fakeram_256x128|fakeregfile_128x64)\s")
MACRO_MODELS = [HERE / "fakeram_256x128.v", HERE / "fakeregfile_128x64.v"]
PACKAGES = [REPO / "rtl" / "pkg" / "ywm_pkg.sv", REPO / "rtl" / "pkg" / "ywm_num_pkg.sv"]
VERILATOR_FLOPS = HERE / "asap7_dff_verilator.v"

# TOP-LEVEL CASE
# One LOAD of A and of B, an MMA and two STORE_ACCs, checked against the model.
TOP_MODULE = "tb_top"
TOP_CASE = "store_acc_n8_unaligned_start"

# Cases of the dot unit test on one dot unit netlist. The accuracy cases take about
# 10 minutes each on a netlist, and c_zero_flag and fp4_block_masking read unit
# (1,1), which a 1 x 1 array does not have, so they are left out.
DOT_CASES = [
    ("tb_dot", "random_fp16_bf16"),
    ("tb_dot", "random_other_formats"),
    ("tb_dot", "directed_corners"),
    ("tb_dot", "directed_other_formats"),
    ("tb_dot", "directed_fp4"),
    ("tb_dot_directed", "directed_back_to_back"),
    ("tb_dot_directed", "directed_with_bubbles"),
    ("tb_dot_sparse", "sparse_index_patterns"),
    ("tb_dot_sparse", "random_sparse_formats"),
    ("tb_dot_sparse", "sparse_fp4_block_masking"),
]

PEAK = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")
WALL = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)")
# A loop that Verilator breaks at this variable of a generated wrapper never settles.
COUNTER_CUT = re.compile(r"%Warning-UNOPTFLAT: .*Circular combinational logic: '([^']*last_combo_seqnum__V)'")
UP_TO_DATE = re.compile(r"^- Verilator: Built from 0\.000 MB sources in 0 modules", re.MULTILINE)


def say(text):
    print(f"netlist: {text}", flush=True)


def cell_models():
    flow = os.environ.get("FLOW_HOME", "")
    folder = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v"))
    if not flow or not models:
        sys.exit("netlist: FAIL, no ASAP7 cell models, FLOW_HOME is not set")
    return models + [folder / "empty.v"]


def count(path):
    cells = macros = 0
    with open(path) as netlist:
        for line in netlist:
            if CELL.match(line):
                cells += 1
            elif MACRO.match(line):
                macros += 1
    return cells, macros


def gib(kib):
    return kib / 2**20


def timed(command, log, **kwargs):
    """Run command under /usr/bin/time -v into log, and return (passed, peak GiB, wall time)."""
    with open(log, "a") as handle:
        handle.write(f"$ {' '.join(map(str, command))}\n")
        handle.flush()
        result = subprocess.run(["/usr/bin/time", "-v", *map(str, command)], stdout=handle,
                                stderr=subprocess.STDOUT, cwd=REPO, **kwargs)
    text = Path(log).read_text()
    peaks, walls = PEAK.findall(text), WALL.findall(text)
    peak = gib(int(peaks[-1])) if peaks else float("nan")
    return result.returncode == 0, peak, walls[-1] if walls else "?"


def netlist_path(results, module, variant):
    return results / module / variant / "1_2_yosys.v"


# UNKNOWN STATE IN ICARUS
def xcheck(module, netlists, build, models):
    """Compile and run the testbench of module on its netlists, True when it printed its pass line."""
    bench = HERE / f"{module}_xcheck_tb.sv"
    macros = sum(count(netlist)[1] for netlist in netlists)
    sources = [*PACKAGES, bench, *netlists, *(MACRO_MODELS if macros else []), *models]
    binary = build / f"{module}.vvp"
    log = build / f"{module}.log"
    log.write_text("")
    compiled, compile_peak, compile_wall = timed(
        ["iverilog", "-g2012", "-o", binary, "-I", REPO / "rtl" / "include", *sources], log)
    if not compiled:
        say(f"{module} FAIL, Icarus did not compile it (see {log})")
        return False, compile_peak, float("nan")
    _, run_peak, run_wall = timed(["vvp", "-n", binary], log)
    text = log.read_text()
    for line in text.splitlines():
        if line.startswith("netlist-xcheck:"):
            print(line)
    passed = re.search(rf"^netlist-xcheck: {module} pass$", text, re.MULTILINE) is not None
    say(f"{module} {'pass' if passed else 'FAIL'}, compile {compile_peak:.2f} GiB in {compile_wall}, "
        f"run {run_peak:.2f} GiB in {run_wall}")
    return passed, compile_peak, run_peak


def whole_block_estimate(results):
    """Cells of the assembled block from its unit netlists, or None when one is missing."""
    total = 0
    for module in UNITS:
        path = netlist_path(results, module, "base")
        if not path.exists():
            return None
        cells, _ = count(path)
        total += cells * (DOT_INSTANCES if module == "ywm_dot_unit" else 1)
    return total


def run_xcheck(args):
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    models = cell_models()
    modules = [f"ywm_{unit}" if f"ywm_{unit}" in UNITS else unit for unit in args.units.split()]
    rows = []
    for module in modules:
        if module not in UNITS:
            sys.exit(f"netlist: FAIL, {module} is not a unit")
        netlist = netlist_path(args.results, module, args.variant)
        if not netlist.exists():
            say(f"{module} FAIL, {netlist} is missing")
            rows.append((module, "missing", "", "", "FAIL"))
            continue
        cells, macros = count(netlist)
        passed, compile_peak, run_peak = xcheck(module, [netlist], build, models)
        rows.append((module, f"{cells:,}" + (f" and {macros} RAM macros" if macros else ""),
                     f"{compile_peak:.2f} GiB", f"{run_peak:.2f} GiB", "pass" if passed else "FAIL"))

    # The whole block runs only where it fits in memory_gib. Known issues in the
    # README lists it as not run.
    if args.variant == "base":
        cells = whole_block_estimate(args.results)
        if cells is None:
            say("whole block not sized, a unit netlist is missing")
        else:
            compile_gib = gib(cells * COMPILE_KIB_PER_CELL)
            estimate = (f"{cells:,} cells need about {compile_gib:.0f} GiB to compile and "
                        f"{gib(cells * RUN_KIB_PER_CELL):.0f} GiB to run in Icarus")
            if compile_gib > args.memory_gib:
                say(f"whole block not run, {estimate}, against {args.memory_gib:g} GiB")
            else:
                block = args.results / "ywm_top" / "hier" / "ywm_top_block.v"
                dot = netlist_path(args.results, "ywm_dot_unit", "base")
                if block.exists():
                    passed, compile_peak, run_peak = xcheck("ywm_top", [block, dot], build, models)
                    result = "pass" if passed else "FAIL"
                else:
                    say(f"whole block FAIL, {block} is missing")
                    compile_peak = run_peak = float("nan")
                    result = "FAIL"
                rows.append(("ywm_top", f"{cells:,}", f"{compile_peak:.2f} GiB", f"{run_peak:.2f} GiB", result))

    say(f"{'unit':14} {'cells':34} {'compile':10} {'run':10} result")
    for row in rows:
        say(f"{row[0]:14} {row[1]:34} {row[2]:10} {row[3]:10} {row[4]}")
    failed = [row[0] for row in rows if row[4] != "pass"]
    say(f"{len(rows) - len(failed)} passed, {len(failed)} failed")
    return bool(rows) and not failed


# TOP-LEVEL TEST IN VERILATOR
# Each unit netlist is verilated and compiled alone into a library (Verilator's
# --lib-create), and the top level instances its generated wrapper. The same
# netlist as a hierarchical block does not fit, because Verilator's top-level
# pass still links every cell of every instance before it replaces the block
# (it passed 2.4 GB at 16 dot units).

# Verilator 5.052 decides whether to inline each cell instance after counting
# every instance of the same cell model, so that stage takes time in the square
# of the count. Each library therefore instances copies of the cell models under
# other names, no more than MODEL_INSTANCES instances to a name.
MODEL_INSTANCES = 1000

# Netlists verilated as several libraries, because one would take more memory
# than the machine has. Each flop goes to one part and each combinational cell
# to the part of the first flop in its fan-out cone, so combinational paths
# cross only from a lower part to a higher one.
PARTS = {"ywm_seq": 8}

# Units whose netlist both drives the dot units and reads their results. Verilator
# sees a library as combinational from every input to every output, so such a
# netlist closes a loop through the dot unit's hierarchical block. Verilator broke
# that loop at the call counter of the block's generated wrapper, which changes on
# every evaluation, so the top level of these runs keeps the dot unit inlined as RTL.
DOT_LOOP_UNITS = {"ywm_seq"}
ASYNC_PINS = {"SETN", "RESETN"}
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?\s*$")
CELL_START = re.compile(r"^\s+(\w+)\s+(\S+)\s*\($")
NET = re.compile(r"(\\\S+|[A-Za-z_]\w*(?:\[\d+\])?)")


def verilator_models(models, netlists):
    """The platform's cell models with its flip-flops replaced by ours.

    Fails when a netlist holds a sequential cell that has no replacement.
    """
    sequential = [path for path in models if "_SEQ_" in path.name]
    names = set(re.findall(r"^module (\w+)", "".join(p.read_text() for p in sequential), re.MULTILINE))
    replaced = set(re.findall(r"^module (\w+)", VERILATOR_FLOPS.read_text(), re.MULTILINE))
    used = set()
    for netlist in netlists:
        used |= set(re.findall(r"^\s+(\w+_ASAP7_75t_R)\s", netlist.read_text(), re.MULTILINE))
    missing = (used & names) - replaced
    if missing:
        sys.exit(f"netlist: FAIL, no Verilator model of {', '.join(sorted(missing))}")
    return [path for path in models if path not in sequential] + [VERILATOR_FLOPS]


def write_if_changed(path, text):
    # an unchanged file keeps its time stamp, so the Verilator build stays up to date
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def model_bodies(models):
    """Text of every cell model module by name, and the names of its outputs."""
    bodies, outputs = {}, {}
    for path in models:
        for match in re.finditer(r"^module (\w+)\b.*?^endmodule", path.read_text(), re.MULTILINE | re.DOTALL):
            bodies[match.group(1)] = match.group(0)
            names = set()
            for line in match.group(0).splitlines():
                declaration = re.match(r"\s*output\s+(?:reg\s+|wire\s+)?(.*?)[;,]?\s*$", line)
                if declaration:
                    names |= {name.strip() for name in declaration.group(1).split(",") if name.strip()}
            outputs[match.group(1)] = names
    return bodies, outputs


class Cell:
    __slots__ = ("kind", "name", "pins")

    def __init__(self, kind, name):
        self.kind, self.name, self.pins = kind, name, []


def read_cells(body):
    """Cells of a netlist body, each with its pins in order."""
    cells, cell = [], None
    for line in body.splitlines():
        if cell is None:
            start = CELL_START.match(line)
            if start and start.group(1) not in ("module", "input", "output", "wire"):
                cell = Cell(start.group(1), start.group(2))
        elif line.strip() == ");":
            cells.append(cell)
            cell = None
        else:
            pin = PIN.match(line)
            if pin is None:
                sys.exit(f"netlist: FAIL, unexpected line in cell {cell.name}: {line.strip()}")
            cell.pins.append((pin.group(1), pin.group(2).strip()))
    return cells


def copies(kinds, bodies):
    """Cell model of each instance renamed to one of its copies, and the text of the copies."""
    used, renamed = {}, []
    for kind in kinds:
        if kind not in bodies:
            renamed.append(kind)
            continue
        number = used.get(kind, 0)
        used[kind] = number + 1
        renamed.append(f"{kind}_copy{number // MODEL_INSTANCES}")
    text = ["`timescale 1ns/10ps"]
    for kind, number in sorted(used.items()):
        for copy in range((number + MODEL_INSTANCES - 1) // MODEL_INSTANCES):
            text.append(re.sub(rf"^module {kind}\b", f"module {kind}_copy{copy}", bodies[kind]))
    return renamed, "\n".join(text) + "\n"


def declare(kind, width, name):
    return f"  {kind} {width} {name};" if width else f"  {kind} {name};"


def cell_text(cell):
    # a space ends every net, because an escaped name runs to the next white space
    pins = ",\n".join(f"    .{pin}({net} )" for pin, net in cell.pins)
    return f"  {cell.kind} {cell.name} (\n{pins}\n  );\n"


def natural(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def partition(cells, outputs, flops, count):
    """Part of every cell, and the nets that each part drives."""
    driver, readers = {}, {}
    for index, cell in enumerate(cells):
        for pin, net in cell.pins:
            if not net:
                continue
            if NET.fullmatch(net) is None:
                sys.exit(f"netlist: FAIL, cell {cell.name} pin {pin} is connected to {net}, not to one net")
            if pin in outputs[cell.kind]:
                driver[net] = index
            else:
                readers.setdefault(net, []).append(index)

    # Flops with asynchronous pins all go to the first part, with the tie cell on those pins
    sequential = [index for index, cell in enumerate(cells) if cell.kind in flops]
    sequential.sort(key=lambda index: (not any(pin in ASYNC_PINS for pin, _ in cells[index].pins),
                                       natural(cells[index].name)))
    asynchronous = sum(1 for index in sequential if any(pin in ASYNC_PINS for pin, _ in cells[index].pins))
    last = len(sequential)
    rank = [last] * len(cells)
    for position, index in enumerate(sequential):
        rank[index] = position

    # Combinational cells in order from inputs to outputs
    pending = [0] * len(cells)
    for index, cell in enumerate(cells):
        if cell.kind not in flops:
            pending[index] = sum(1 for pin, net in cell.pins if pin not in outputs[cell.kind]
                                 and net in driver and cells[driver[net]].kind not in flops)
    order = [index for index, cell in enumerate(cells) if cell.kind not in flops and pending[index] == 0]
    for index in order:
        cell = cells[index]
        for pin, net in cell.pins:
            if pin in outputs[cell.kind]:
                for reader in readers.get(net, ()):
                    if cells[reader].kind not in flops:
                        pending[reader] -= 1
                        if pending[reader] == 0:
                            order.append(reader)
    if len(order) + len(sequential) != len(cells):
        sys.exit("netlist: FAIL, the netlist has a combinational loop")

    # First flop in the fan-out cone of each combinational cell
    for index in reversed(order):
        cell = cells[index]
        for pin, net in cell.pins:
            if pin in outputs[cell.kind]:
                for reader in readers.get(net, ()):
                    rank[index] = min(rank[index], rank[reader])

    # Parts of about equal cell counts along the flop order. When the flops with
    # asynchronous pins take more than a part, the other parts share the rest.
    weight = [0] * (last + 1)
    for index in range(len(cells)):
        weight[rank[index]] += 1
    first = sum(weight[:asynchronous])
    rest = count if first * count < len(cells) else count - 1
    part_of_rank, before = [], 0
    for position in range(last + 1):
        if position < asynchronous:
            part_of_rank.append(0)
        elif rest == count:
            part_of_rank.append(min(count - 1, before * count // len(cells)))
        else:
            part_of_rank.append(1 + min(count - 2, (before - first) * rest // (len(cells) - first)))
        before += weight[position]
    part_of_rank[last] = count - 1
    if len(set(part_of_rank)) < count:
        sys.exit(f"netlist: FAIL, the netlist does not fill {count} parts")
    part = [part_of_rank[rank[index]] for index in range(len(cells))]

    for index in sequential:
        for pin, net in cells[index].pins:
            if pin != "D" and pin not in outputs[cells[index].kind] and net in driver \
                    and part[driver[net]] != part[index]:
                sys.exit(f"netlist: FAIL, pin {pin} of flop {cells[index].name} would cross between parts")
    return part, {net: part[index] for net, index in driver.items()}, readers


def prepare(module, source, folder, parts):
    """Write the libraries of a unit netlist and the unit module around them.

    Returns the file of the unit module, the other sources that the top level
    reads and the names of the libraries.
    """
    text = source.read_text()
    header = re.search(rf"^module {module}\((.*?)\);", text, re.MULTILINE | re.DOTALL)
    if header is None or len(re.findall(r"^module ", text, re.MULTILINE)) != 1:
        sys.exit(f"netlist: FAIL, {source} does not hold exactly one module, {module}")
    name = f"{module}_gates"
    ports = [port.strip() for port in header.group(1).split(",")]
    body = text[header.end():]
    declarations = re.findall(r"^\s*((?:input|output)\s+(?:\[[^\]]+\]\s+)?[\w$]+)\s*;", body, re.MULTILINE)
    if len(declarations) != len(ports):
        sys.exit(f"netlist: FAIL, the ports of {source} are not all declared on one line each")

    # Unit with the parameters that ywm_top sets, unused, around the libraries
    parameters = UNITS[module]
    lines = [f"module {module}"]
    if parameters:
        lines.append("#(\n" + ",\n".join(f"    parameter {key} = {value}" for key, value in parameters.items()) + "\n)")
    lines.append(f"({', '.join(ports)});")
    lines += [f"  {declaration};" for declaration in declarations]
    lines.append(f"  {name} u_gates (" + ", ".join(f".{port}({port})" for port in ports) + ");")
    if parameters:
        check = " || ".join(f"{key} != {value}" for key, value in parameters.items())
        lines.append(f'  initial if ({check}) $fatal(1, "netlist: the {module} netlist has only its '
                     'default build");')
    lines.append("endmodule")
    unit = folder / f"{module}_netlist.v"
    write_if_changed(unit, "\n".join(lines) + "\n")

    models = verilator_models(cell_models(), [source])
    bodies, outputs = model_bodies(models)
    if parts == 1:
        lines = body.splitlines(keepends=True)
        starts = [number for number, line in enumerate(lines) if CELL.match(line)]
        kinds, text = copies([lines[number].split()[0] for number in starts], bodies)
        for number, kind in zip(starts, kinds):
            lines[number] = lines[number].replace(lines[number].split()[0], kind, 1)
        write_if_changed(folder / f"{name}_models.v", text)
        write_if_changed(folder / f"{name}.v", f"module {name}({header.group(1)});" + "".join(lines))
        return unit, [], [name]

    cells = read_cells(body)
    unknown = {cell.kind for cell in cells} - set(bodies)
    if unknown:
        sys.exit(f"netlist: FAIL, {module} is split but holds {', '.join(sorted(unknown))}")
    flops = set(re.findall(r"^module (\w+)", VERILATOR_FLOPS.read_text(), re.MULTILINE))
    part, owner, readers = partition(cells, outputs, flops, parts)
    widths = {}
    for declaration in declarations:
        direction, *rest = declaration.split()
        widths[rest[-1]] = (direction, " ".join(rest[:-1]))

    # Nets that leave each part, grouped by the part that takes them, with the output ports last.
    # A part takes its nets in the same order, so that each pair of parts is joined by one range.
    leaving = [[] for _ in range(parts)]
    entering = [[] for _ in range(parts)]
    for net, source_part in sorted(owner.items(), key=lambda item: natural(item[0])):
        for other in sorted({part[reader] for reader in readers.get(net, ())} - {source_part}):
            leaving[source_part].append((other, net))
            entering[other].append((source_part, net))
        if widths.get(re.sub(r"\[\d+\]$", "", net), ("",))[0] == "output":
            leaving[source_part].append((parts, net))
    for nets in leaving + entering:
        nets.sort(key=lambda entry: entry[0])

    names = []
    for number in range(parts):
        members = [cell for cell, member in zip(cells, part) if member == number]
        used = {net for cell in members for _, net in cell.pins if net} | {net for _, net in entering[number]}
        buses = {re.sub(r"\[\d+\]$", "", net) for net in used}
        inputs = [port for port in ports if port in buses and widths[port][0] == "input"]
        part_name = f"{name}_{number}"
        lines = [f"module {part_name}({', '.join(inputs + ['cross_i', 'cross_o'])});"]
        lines += [declare("input", widths[port][1], port) for port in inputs]
        lines.append(f"  input [{max(len(entering[number]), 1) - 1}:0] cross_i;")
        lines.append(f"  output [{max(len(leaving[number]), 1) - 1}:0] cross_o;")
        lines += [declare("wire", widths[port][1], port) for port in ports
                  if port in buses and widths[port][0] == "output"]
        lines += [f"  wire {net} ;" for net in sorted(used, key=natural) if net not in ports
                  and re.sub(r"\[\d+\]$", "", net) not in widths]
        lines += [f"  assign {net} = cross_i[{bit}];" for bit, (_, net) in enumerate(entering[number])]
        lines += [f"  assign cross_o[{bit}] = {net} ;" for bit, (_, net) in enumerate(leaving[number])]
        kinds, text = copies([cell.kind for cell in members], bodies)
        for cell, kind in zip(members, kinds):
            cell.kind = kind
        write_if_changed(folder / f"{part_name}_models.v", text)
        netlist = "\n".join(lines) + "\n" + "".join(cell_text(cell) for cell in members) + "endmodule\n"
        write_if_changed(folder / f"{part_name}.v", netlist)
        names.append(part_name)
        say(f"block {module}: part {number} has {len(members):,} cells, takes {len(entering[number]):,} nets "
            f"from the other parts and gives {len(leaving[number]):,}")

    # Unit netlist that joins the parts
    lines = [f"module {name}({', '.join(ports)});"]
    lines += [f"  {declaration};" for declaration in declarations]
    for number in range(parts):
        lines.append(f"  wire [{max(len(entering[number]), 1) - 1}:0] part{number}_i;")
        lines.append(f"  wire [{max(len(leaving[number]), 1) - 1}:0] part{number}_o;")
    for number in range(parts):
        members = {re.sub(r"\[\d+\]$", "", net) for cell, member in zip(cells, part) if member == number
                   for _, net in cell.pins if net}
        connections = [f".{port}({port})" for port in ports if port in members and widths[port][0] == "input"]
        connections += [f".cross_i(part{number}_i)", f".cross_o(part{number}_o)"]
        lines.append(f"  {name}_{number} u_part{number} ({', '.join(connections)});")
    for number in range(parts):
        for other in range(parts + 1):
            given = [bit for bit, (taker, _) in enumerate(leaving[number]) if taker == other]
            if not given:
                continue
            if other < parts:
                taken = [bit for bit, (giver, _) in enumerate(entering[other]) if giver == number]
                lines.append(f"  assign part{other}_i[{taken[-1]}:{taken[0]}] = "
                             f"part{number}_o[{given[-1]}:{given[0]}];")
                continue
            # Output bits in runs of one bus
            runs = []
            for bit in given:
                bus = re.fullmatch(r"(\w+)\[(\d+)\]", leaving[number][bit][1])
                key = (bus.group(1), int(bus.group(2))) if bus else (leaving[number][bit][1], None)
                last = runs[-1] if runs else None
                if last and key[1] is not None and last[0] == key[0] and last[2] == key[1] - 1 \
                        and last[4] == bit - 1:
                    last[2], last[4] = key[1], bit
                else:
                    runs.append([key[0], key[1], key[1], bit, bit])
            for bus, low, high, first, final in runs:
                target = bus if low is None else f"{bus}[{high}:{low}]"
                lines.append(f"  assign {target} = part{number}_o[{final}:{first}];")
    lines.append("endmodule")
    joined = folder / f"{name}.v"
    write_if_changed(joined, "\n".join(lines) + "\n")
    return unit, [joined], names


def library(module, source, build, parts, jobs=1):
    """Build the netlist of module into one or more Verilator libraries.

    Up to jobs libraries are built at once. Returns the sources and archives that
    the top level takes, or None when a step failed.
    """
    folder = build / "lib" / module
    folder.mkdir(parents=True, exist_ok=True)
    log = build / f"lib_{module}.log"
    log.write_text("")
    split, split_peak, split_wall = timed([sys.executable, __file__, "prepare", "--build", build,
                                           "--units", module, "--source", source, "--parts", str(parts)], log)
    if not split:
        say(f"block {module}: netlist not prepared, FAILED, see {log}")
        return None
    for line in log.read_text().splitlines():
        if line.startswith("netlist: "):
            print(line, flush=True)
    sources, archives = library_files(module, build)
    say(f"block {module}: netlist prepared at {split_peak:.2f} GiB in {split_wall}")

    _, macros = count(source)
    models = verilator_models(cell_models(), [source]) + (MACRO_MODELS if macros else [])
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        made = list(pool.map(lambda archive: verilate_library(archive, folder, models, build), archives))
    return (sources, archives) if all(made) else None


def verilate_library(archive, folder, models, build):
    """Verilate and compile one library, True when both passed."""
    from common.ywm_build import build_jobs

    name, directory = archive.parent.name, archive.parent
    log = build / f"lib_{name}.log"
    log.write_text("")
    made, verilate_peak, verilate_wall = timed(
        ["verilator", "--cc", "--lib-create", name, "--top-module", name, "-Mdir", directory,
         "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
         "--output-split", "20000", "--output-split-cfuncs", "2000", folder / f"{name}.v", *models,
         folder / f"{name}_models.v"], log)
    if made:
        made, compile_peak, compile_wall = timed(
            ["make", "-C", directory, "-f", f"V{name}.mk", f"-j{build_jobs()}", f"lib{name}.a",
             "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"], log)
    else:
        compile_peak, compile_wall = float("nan"), "?"
    if made:
        settled_wrapper(name, directory, folder)
    # Verilator reports no module read when its output was already up to date.
    if made and UP_TO_DATE.search(log.read_text()):
        say(f"block {name}: library up to date, not rebuilt")
    else:
        say(f"block {name}: verilated at {verilate_peak:.2f} GiB in {verilate_wall}, compiled at "
            f"{compile_peak:.2f} GiB in {compile_wall}{'' if made else ', FAILED, see ' + str(log)}")
    return made


def settled_wrapper(name, directory, folder):
    """Write the wrapper of library name with outputs that settle in a loop, and return its file.

    The generated wrapper takes the clocked or the combinational outputs by comparing
    two values of the library's call counter, which changes on every call. When the
    wrapper sits in a loop, Verilator may break the loop at that counter and then never
    settles. This copy counts clock events instead and runs the combinational update
    again after each one, so its outputs are always the combinational ones.
    """
    text = (directory / f"{name}.sv").read_text()
    edits = [
        (r"time last_combo_seqnum__V;\n\s*time last_seq_seqnum__V;", "longint unsigned seq_edges__V;"),
        (rf"(\n\s*)last_combo_seqnum__V = ({name}_protectlib_combo_update\((?:[^;]*?)\n\s*\));",
         r"\1// reads the edge count only to run again after every clock event"
         r"\1if (seq_edges__V != '1) void'(\2);"),
        (rf"(\n\s*)last_seq_seqnum__V <= ({name}_protectlib_seq_update\((?:[^;]*?)\n\s*\));",
         r"\1void'(\2);\1seq_edges__V <= seq_edges__V + 1;"),
        (r"if \(last_seq_seqnum__V > last_combo_seqnum__V\) begin\n.*?end else begin\n(.*?)\n\s*end\n",
         r"\1\n"),
    ]
    for pattern, replacement in edits:
        text, found = re.subn(pattern, replacement, text, flags=re.DOTALL)
        if found != 1:
            sys.exit(f"netlist: FAIL, the wrapper of {name} does not have the expected form ({pattern})")
    if "seqnum" in text:
        sys.exit(f"netlist: FAIL, the wrapper of {name} still reads a call counter")
    wrapper = folder / f"{name}_wrapper.sv"
    write_if_changed(wrapper, text)
    return wrapper


def run_prepare(args):
    module = args.units
    folder = args.build.resolve() / "lib" / module
    unit, others, names = prepare(module, args.source.resolve(), folder, args.parts)
    lines = [f"source {path}" for path in (unit, *others)] + [f"library {name}" for name in names]
    write_if_changed(folder / "libraries.txt", "\n".join(lines) + "\n")


def library_files(module, build):
    """Sources and archives of the libraries of module that library() prepared."""
    folder = build / "lib" / module
    entries = [line.split(" ", 1) for line in (folder / "libraries.txt").read_text().splitlines()]
    names = [value for kind, value in entries if kind == "library"]
    sources = [Path(value) for kind, value in entries if kind == "source"]
    sources += [folder / f"{name}_wrapper.sv" for name in names]
    return sources, [folder / name / f"lib{name}.a" for name in names]


def top_build(modules, build, log=None):
    from common.ywm_build import TOP_TOPLEVEL, build as verilate
    from common.ywm_build import read_filelist

    rtl, _ = read_filelist("rtl/ywm_top.f")
    rtl = [path for path in rtl if path.stem not in modules]
    files = [library_files(module, build) for module in modules]
    tag = run_tag(modules)
    # The runner takes no archive as a source, so each goes to Verilator as an argument.
    runner = verilate(f"netlist_top_{tag}", TOP_TOPLEVEL, [],
                      extra_sources=[*rtl, REPO / "dv" / "tb" / "ywm_tb_top.sv",
                                     *(path for sources, _ in files for path in sources)],
                      extra_args=[f"-I{REPO / 'rtl' / 'include'}",
                                  *(str(path) for _, archives in files for path in archives)],
                      ports_only=True, coverage=False, log_file=log,
                      hier_blocks=not DOT_LOOP_UNITS & set(modules))
    return runner, f"netlist_top_{tag}"


def run_tag(modules):
    return "all" if len(modules) == len(UNITS) else "_".join(m.removeprefix("ywm_") for m in modules)


def top_run(results, modules, build, parts, jobs):
    """Build each netlist library, then the top level around them, then run the case."""
    tag = run_tag(modules)
    missing = [m for m in modules if not netlist_path(results, m, "base").exists()]
    if missing:
        say(f"top-level test with {tag} FAIL, no netlist of {', '.join(missing)}")
        return False
    for module in modules:
        if library(module, netlist_path(results, module, "base"), build, parts.get(module, 1), jobs) is None:
            return False

    log = build / f"top_{tag}_build.log"
    log.write_text("")
    built, peak, wall = timed([sys.executable, __file__, "top-build", "--build", build,
                               "--units", " ".join(modules)], log)
    say(f"top level with {tag} as netlist: built at {peak:.2f} GiB in {wall}"
        f"{'' if built else ', FAILED, see ' + str(log)}")
    if not built:
        return False
    counters = sorted(set(COUNTER_CUT.findall(log.read_text())))
    if counters:
        say(f"top level with {tag} as netlist FAIL, Verilator breaks a loop at a wrapper's call "
            f"counter, which never settles: {', '.join(counters)}")
        return False

    from cocotb_tools.runner import get_results
    from common.ywm_build import TOP_TOPLEVEL, run

    runner, name = top_build(modules, build, log=build / f"top_{tag}_check.log")
    fresh_results(name, TOP_MODULE, TOP_CASE)
    start = time.monotonic()
    directory = run(runner, name, TOP_TOPLEVEL, TOP_MODULE, REPO / "dv" / "top",
                    testcase=TOP_CASE, seed=1)
    results_xml = directory / "results.xml"
    tests, failed = get_results(results_xml) if results_xml.exists() else (0, 0)
    passed = tests > 0 and failed == 0
    say(f"top-level test {TOP_CASE} with {tag} as netlist: {'pass' if passed else 'FAIL'} "
        f"in {time.monotonic() - start:.0f} s")
    return passed


def fresh_results(name, module, testcase):
    # A simulator that dies before it writes its results must not leave the last run's file.
    from common.ywm_build import run_directory

    (run_directory(name, module, testcase) / "results.xml").unlink(missing_ok=True)


def dot_test(results, build, parts):
    """Cases of the dot unit test on a 1 x 1 dot array whose unit is the dot unit netlist."""
    from cocotb_tools.runner import get_results
    from common.ywm_build import build as verilate
    from common.ywm_build import run

    source = netlist_path(results, "ywm_dot_unit", "base")
    if not source.exists():
        say(f"dot unit test FAIL, {source} is missing")
        return False
    if library("ywm_dot_unit", source, build, parts.get("ywm_dot_unit", 1)) is None:
        return False
    sys.path.insert(0, str(REPO / "dv" / "unit" / "dot"))
    netlist, archives = library_files("ywm_dot_unit", build)
    sources = [REPO / "rtl" / "dot" / "ywm_dot_array.sv", REPO / "dv" / "unit" / "dot" / "ywm_dot_tb.sv",
               *netlist]
    runner = verilate("dot_netlist", "ywm_dot_tb", ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f",
                                                   "rtl/opc/ywm_opc.f"],
                      extra_sources=sources, extra_args=[str(path) for path in archives], parameters={"Rows": 1, "Cols": 1},
                      ports_only=True, coverage=False, log_file=build / "dot_netlist_build.log")
    passed = True
    for module, testcase in DOT_CASES:
        fresh_results("dot_netlist", module, testcase)
        start = time.monotonic()
        directory = run(runner, "dot_netlist", "ywm_dot_tb", module, REPO / "dv" / "unit" / "dot",
                        testcase=testcase, seed=1)
        results_xml = directory / "results.xml"
        tests, failed = get_results(results_xml) if results_xml.exists() else (0, 0)
        result = "pass" if tests > 0 and failed == 0 else "FAIL"
        passed = passed and result == "pass"
        say(f"dot unit test on the dot unit netlist, {testcase}: {result} in {time.monotonic() - start:.0f} s")
    return passed


def run_top(args):
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    if args.whole:
        runs = [list(UNITS)]
    else:
        runs = [[f"ywm_{unit}" if f"ywm_{unit}" in UNITS else unit] for unit in args.units.split()]
    rows = []
    for modules in runs:
        if any(module not in UNITS for module in modules):
            sys.exit(f"netlist: FAIL, {' '.join(modules)} is not a unit")
        passed = top_run(args.results, modules, build, args.split, args.library_jobs)
        rows.append(("every unit" if args.whole else modules[0], passed))
    if args.dot_test:
        rows.append(("dot unit test", dot_test(args.results, build, args.split)))

    for label, passed in rows:
        say(f"{label:14} {'pass' if passed else 'FAIL'}")
    failed = [label for label, passed in rows if not passed]
    say(f"{len(rows) - len(failed)} passed, {len(failed)} failed")
    return bool(rows) and not failed


def main():
    parser = argparse.ArgumentParser(description="Synthesized unit netlists in simulation.")
    parser.add_argument("step", choices=("xcheck", "top", "top-build", "prepare"))
    parser.add_argument("--results", type=Path, default=REPO / "syn" / "work" / "results" / "asap7")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--units", default=" ".join(UNITS))
    parser.add_argument("--variant", choices=("base", "pnr"), default="base",
                        help="netlists of make synth (base) or of the layout builds (pnr)")
    parser.add_argument("--memory-gib", type=float, default=3.0,
                        help="memory that Icarus may take for the whole block")
    parser.add_argument("--whole", action="store_true", help="one top-level run with every unit as netlist")
    parser.add_argument("--dot-test", action="store_true", help="also the dot unit test on its netlist")
    parser.add_argument("--split", default="", help="UNIT=PARTS for each unit to verilate in parts, "
                        f"instead of {' '.join(f'{key}={value}' for key, value in PARTS.items())}")
    parser.add_argument("--library-jobs", type=int, default=1, help="libraries of one unit built at once")
    parser.add_argument("--source", type=Path, help="netlist to prepare")
    parser.add_argument("--parts", type=int, default=1, help="libraries to prepare it as")
    args = parser.parse_args()
    args.results = args.results.resolve()
    split = dict(PARTS)
    for entry in args.split.split():
        unit, _, count = entry.partition("=")
        split[f"ywm_{unit}" if f"ywm_{unit}" in UNITS else unit] = int(count)
    args.split = split
    sys.path[0:0] = [str(REPO / "dv")]

    if args.step == "xcheck":
        sys.exit(0 if run_xcheck(args) else 1)
    if args.step == "top":
        sys.exit(0 if run_top(args) else 1)
    if args.step == "prepare":
        run_prepare(args)
        return
    top_build(args.units.split(), args.build.resolve())


if __name__ == "__main__":
    main()
