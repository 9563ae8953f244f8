import argparse
import os
import re
import subprocess
import sys
import time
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


def library(module, source, build):
    """Build the netlist of module into a Verilator library of module_gates.

    Returns the wrapper that the library generates, its archive and the module with
    the unit's parameters that instances it, or None when a step failed.
    """
    name = f"{module}_gates"
    folder = build / "lib" / module
    folder.mkdir(parents=True, exist_ok=True)
    text = source.read_text()
    header = re.search(rf"^module {module}\((.*?)\);", text, re.MULTILINE | re.DOTALL)
    if header is None or len(re.findall(r"^module ", text, re.MULTILINE)) != 1:
        sys.exit(f"netlist: FAIL, {source} does not hold exactly one module, {module}")
    netlist = folder / f"{name}.v"
    write_if_changed(netlist, text[:header.start()] + f"module {name}(" + text[header.start() + len(f"module {module}("):])

    # Unit with the parameters that ywm_top sets, unused, around the library
    ports = [port.strip() for port in header.group(1).split(",")]
    body = text[header.end():]
    declarations = re.findall(r"^\s*((?:input|output)\s+(?:\[[^\]]+\]\s+)?[\w$]+)\s*;", body, re.MULTILINE)
    if len(declarations) != len(ports):
        sys.exit(f"netlist: FAIL, the ports of {source} are not all declared on one line each")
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

    log = build / f"lib_{module}.log"
    log.write_text("")
    _, macros = count(netlist)
    models = verilator_models(cell_models(), [netlist]) + (MACRO_MODELS if macros else [])
    from common.ywm_build import build_jobs
    made, verilate_peak, verilate_wall = timed(
        ["verilator", "--cc", "--lib-create", name, "--top-module", name, "-Mdir", folder,
         "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
         "--output-split", "20000", "--output-split-cfuncs", "2000", netlist, *models], log)
    if made:
        made, compile_peak, compile_wall = timed(
            ["make", "-C", folder, "-f", f"V{name}.mk", f"-j{build_jobs()}", f"lib{name}.a",
             "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"], log)
    else:
        compile_peak, compile_wall = float("nan"), "?"
    # Verilator reports no module read when its output was already up to date.
    if made and UP_TO_DATE.search(log.read_text()):
        say(f"block {module}: library up to date, not rebuilt")
    else:
        say(f"block {module}: verilated at {verilate_peak:.2f} GiB in {verilate_wall}, compiled at "
            f"{compile_peak:.2f} GiB in {compile_wall}{'' if made else ', FAILED, see ' + str(log)}")
    if not made:
        return None
    return folder / f"{name}.sv", folder / f"lib{name}.a", unit


def library_files(module, build):
    folder = build / "lib" / module
    return [folder / f"{module}_netlist.v", folder / f"{module}_gates.sv", folder / f"lib{module}_gates.a"]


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
                                     *(path for unit in files for path in unit[:2])],
                      extra_args=[f"-I{REPO / 'rtl' / 'include'}", *(str(unit[2]) for unit in files)],
                      ports_only=True, coverage=False, log_file=log)
    return runner, f"netlist_top_{tag}"


def run_tag(modules):
    return "all" if len(modules) == len(UNITS) else "_".join(m.removeprefix("ywm_") for m in modules)


def top_run(results, modules, build):
    """Build each netlist library, then the top level around them, then run the case."""
    tag = run_tag(modules)
    missing = [m for m in modules if not netlist_path(results, m, "base").exists()]
    if missing:
        say(f"top-level test with {tag} FAIL, no netlist of {', '.join(missing)}")
        return False
    for module in modules:
        if library(module, netlist_path(results, module, "base"), build) is None:
            return False

    log = build / f"top_{tag}_build.log"
    log.write_text("")
    built, peak, wall = timed([sys.executable, __file__, "top-build", "--build", build,
                               "--units", " ".join(modules)], log)
    say(f"top level with {tag} as netlist: built at {peak:.2f} GiB in {wall}"
        f"{'' if built else ', FAILED, see ' + str(log)}")
    if not built:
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


def dot_test(results, build):
    """Cases of the dot unit test on a 1 x 1 dot array whose unit is the dot unit netlist."""
    from cocotb_tools.runner import get_results
    from common.ywm_build import build as verilate
    from common.ywm_build import run

    source = netlist_path(results, "ywm_dot_unit", "base")
    if not source.exists():
        say(f"dot unit test FAIL, {source} is missing")
        return False
    if library("ywm_dot_unit", source, build) is None:
        return False
    sys.path.insert(0, str(REPO / "dv" / "unit" / "dot"))
    unit, wrapper, archive = library_files("ywm_dot_unit", build)
    sources = [REPO / "rtl" / "dot" / "ywm_dot_array.sv", REPO / "dv" / "unit" / "dot" / "ywm_dot_tb.sv",
               unit, wrapper]
    runner = verilate("dot_netlist", "ywm_dot_tb", ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f",
                                                   "rtl/opc/ywm_opc.f"],
                      extra_sources=sources, extra_args=[str(archive)], parameters={"Rows": 1, "Cols": 1},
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
        passed = top_run(args.results, modules, build)
        rows.append(("every unit" if args.whole else modules[0], passed))
    if args.dot_test:
        rows.append(("dot unit test", dot_test(args.results, build)))

    for label, passed in rows:
        say(f"{label:14} {'pass' if passed else 'FAIL'}")
    failed = [label for label, passed in rows if not passed]
    say(f"{len(rows) - len(failed)} passed, {len(failed)} failed")
    return bool(rows) and not failed


def main():
    parser = argparse.ArgumentParser(description="Synthesized unit netlists in simulation.")
    parser.add_argument("step", choices=("xcheck", "top", "top-build"))
    parser.add_argument("--results", type=Path, default=REPO / "syn" / "work" / "results" / "asap7")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--units", default=" ".join(UNITS))
    parser.add_argument("--variant", choices=("base", "pnr"), default="base",
                        help="netlists of make synth (base) or of the layout builds (pnr)")
    parser.add_argument("--memory-gib", type=float, default=3.0,
                        help="memory that Icarus may take for the whole block")
    parser.add_argument("--whole", action="store_true", help="one top-level run with every unit as netlist")
    parser.add_argument("--dot-test", action="store_true", help="also the dot unit test on its netlist")
    args = parser.parse_args()
    args.results = args.results.resolve()
    sys.path[0:0] = [str(REPO / "dv")]

    if args.step == "xcheck":
        sys.exit(0 if run_xcheck(args) else 1)
    if args.step == "top":
        sys.exit(0 if run_top(args) else 1)
    top_build(args.units.split(), args.build.resolve())


if __name__ == "__main__":
    main()
