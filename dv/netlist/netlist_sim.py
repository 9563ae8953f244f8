import argparse
import os
import re
import subprocess
import sys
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
# units with a size parameter that their layout build reduces
LAYOUT_UNITS = ("ywm_bar", "ywm_cmd", "ywm_tdma")

# Icarus Verilog 13 with the ASAP7 RVT cell models, per cell of a synthesized netlist,
# measured on bar (41,473 cells), tdma (127,418) and tmem (186,411): compile 10.0 to
# 12.3 KiB and run 3.5 to 4.7 KiB. The larger figures are used.
COMPILE_KIB_PER_CELL = 12.3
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
def xcheck(module, netlist, build, models):
    """Compile and run the unit's testbench on its netlist, True when it printed its pass line."""
    bench = HERE / f"{module}_xcheck_tb.sv"
    _, macros = count(netlist)
    sources = [*PACKAGES, bench, netlist, *(MACRO_MODELS if macros else []), *models]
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
        passed, compile_peak, run_peak = xcheck(module, netlist, build, models)
        rows.append((module, f"{cells:,}" + (f" and {macros} RAM macros" if macros else ""),
                     f"{compile_peak:.2f} GiB", f"{run_peak:.2f} GiB", "pass" if passed else "FAIL"))

    # The whole block is only sized here, and Known issues in the README lists it.
    if args.variant == "base":
        cells = whole_block_estimate(args.results)
        if cells is None:
            say("whole block not sized, a unit netlist is missing")
        else:
            compile_gib = gib(cells * COMPILE_KIB_PER_CELL)
            say(f"whole block not run, {cells:,} cells would need about {compile_gib:.0f} GiB to "
                f"compile and {gib(cells * RUN_KIB_PER_CELL):.0f} GiB to run in Icarus")

    say(f"{'unit':14} {'cells':34} {'compile':10} {'run':10} result")
    for row in rows:
        say(f"{row[0]:14} {row[1]:34} {row[2]:10} {row[3]:10} {row[4]}")
    failed = [row[0] for row in rows if row[4] != "pass"]
    say(f"{len(rows) - len(failed)} passed, {len(failed)} failed")
    return not failed


# TOP-LEVEL TEST IN VERILATOR
def with_parameters(module, source, target):
    """Copy a unit netlist with the parameters that ywm_top sets declared, unused."""
    text = source.read_text()
    header = f"module {module}("
    if text.count(header) != 1 or len(re.findall(r"^module ", text, re.MULTILINE)) != 1:
        sys.exit(f"netlist: FAIL, {source} does not hold exactly one module, {module}")
    parameters = UNITS[module]
    if parameters:
        declared = ",\n".join(f"  parameter {name} = {value}" for name, value in parameters.items())
        check = " || ".join(f"{name} != {value}" for name, value in parameters.items())
        text = text.replace(header, f"module {module} #(\n{declared}\n) (", 1)
        end = text.index("endmodule")
        text = (text[:end] + f'  initial if ({check}) $fatal(1, "netlist: the {module} netlist '
                f'has only its default build");\n' + text[end:])
    # an unchanged copy keeps its time stamp, so the Verilator build stays up to date
    if not target.exists() or target.read_text() != text:
        target.write_text(text)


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


def top_sources(results, modules, build):
    """Sources of ywm_tb_top with the given units as netlists and the rest as RTL.

    Each netlist unit is a hierarchical block, so the 64 dot units are one build.
    """
    sys.path[0:0] = [str(REPO / "dv")]
    from common.ywm_build import read_filelist

    rtl, _ = read_filelist("rtl/ywm_top.f")
    rtl = [path for path in rtl if path.stem not in modules]
    netlists = []
    for module in modules:
        target = build / f"{module}.v"
        with_parameters(module, netlist_path(results, module, "base"), target)
        netlists.append(target)
    config = build / "netlist_blocks.vlt"
    text = "`verilator_config\n" + "".join(f'hier_block -module "{m}"\n' for m in modules)
    if not config.exists() or config.read_text() != text:
        config.write_text(text)
    macros = MACRO_MODELS if {"ywm_tmem", "ywm_acc"} & set(modules) else []
    models = verilator_models(cell_models(), netlists)
    return [config, *rtl, REPO / "dv" / "tb" / "ywm_tb_top.sv", *netlists, *macros, *models]


def top_build(results, modules, build, log=None):
    from common.ywm_build import TOP_TOPLEVEL, build as verilate

    tag = "all" if len(modules) == len(UNITS) else "_".join(m.removeprefix("ywm_") for m in modules)
    sources = top_sources(results, modules, build)
    runner = verilate(f"netlist_top_{tag}", TOP_TOPLEVEL, [], extra_sources=sources,
                      extra_args=[f"-I{REPO / 'rtl' / 'include'}"], ports_only=True,
                      coverage=False, log_file=log)
    return runner, f"netlist_top_{tag}"


def top_run(results, modules, build):
    """Build the top level with modules as netlists under /usr/bin/time, then run the case."""
    tag = "all" if len(modules) == len(UNITS) else "_".join(m.removeprefix("ywm_") for m in modules)
    missing = [m for m in modules if not netlist_path(results, m, "base").exists()]
    if missing:
        say(f"top-level test with {tag} FAIL, no netlist of {', '.join(missing)}")
        return False, float("nan"), ""
    log = build / f"top_{tag}_build.log"
    log.write_text("")
    built, peak, wall = timed([sys.executable, __file__, "top-build", "--results", results,
                               "--build", build, "--units", " ".join(modules)], log)
    say(f"top-level build with {tag} as netlist: {peak:.2f} GiB peak, {wall} "
        f"({'built' if built else 'FAILED, see ' + str(log)})")
    if not built:
        return False, peak, wall

    from cocotb_tools.runner import get_results
    from common.ywm_build import TOP_TOPLEVEL, run

    runner, name = top_build(results, modules, build, log=build / f"top_{tag}_check.log")
    directory = run(runner, name, TOP_TOPLEVEL, TOP_MODULE, REPO / "dv" / "top",
                    testcase=TOP_CASE, seed=1)
    results_xml = directory / "results.xml"
    tests, failed = get_results(results_xml) if results_xml.exists() else (0, 0)
    passed = tests > 0 and failed == 0
    say(f"top-level test {TOP_CASE} with {tag} as netlist: {'pass' if passed else 'FAIL'}")
    return passed, peak, wall


def dot_test(results, build):
    """Cases of the dot unit test on a 1 x 1 dot array whose unit is the dot unit netlist."""
    from cocotb_tools.runner import get_results
    from common.ywm_build import build as verilate
    from common.ywm_build import run

    source = netlist_path(results, "ywm_dot_unit", "base")
    if not source.exists():
        say(f"dot unit test FAIL, {source} is missing")
        return False
    # Not named after the module, so that this build stays flat. The single
    # instance needs no hierarchical block.
    dot = build / "ywm_dot_unit_netlist.v"
    with_parameters("ywm_dot_unit", source, dot)
    models = verilator_models(cell_models(), [dot])
    sys.path.insert(0, str(REPO / "dv" / "unit" / "dot"))
    sources = [REPO / "rtl" / "dot" / "ywm_dot_array.sv", REPO / "dv" / "unit" / "dot" / "ywm_dot_tb.sv",
               dot, *models]
    runner = verilate("dot_netlist", "ywm_dot_tb", ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f",
                                                   "rtl/opc/ywm_opc.f"],
                      extra_sources=sources, parameters={"Rows": 1, "Cols": 1}, ports_only=True,
                      coverage=False, log_file=build / "dot_netlist_build.log")
    passed = True
    for module, testcase in DOT_CASES:
        directory = run(runner, "dot_netlist", "ywm_dot_tb", module, REPO / "dv" / "unit" / "dot",
                        testcase=testcase, seed=1)
        tests, failed = get_results(directory / "results.xml")
        result = "pass" if tests > 0 and failed == 0 else "FAIL"
        passed = passed and result == "pass"
        say(f"dot unit test on the dot unit netlist, {testcase}: {result}")
    return passed


def run_top(args):
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    sys.path[0:0] = [str(REPO / "dv")]
    if args.whole:
        runs = [list(UNITS)]
    else:
        runs = [[f"ywm_{unit}" if f"ywm_{unit}" in UNITS else unit] for unit in args.units.split()]
    rows = []
    for modules in runs:
        passed, peak, wall = top_run(args.results, modules, build)
        label = "every unit" if args.whole else modules[0]
        rows.append((label, f"{peak:.2f} GiB", wall, "pass" if passed else "FAIL"))
    if args.dot_test:
        rows.append(("dot unit test", "", "", "pass" if dot_test(args.results, build) else "FAIL"))

    say(f"{'netlist':14} {'build peak':12} {'build time':12} result")
    for row in rows:
        say(f"{row[0]:14} {row[1]:12} {row[2]:12} {row[3]}")
    failed = [row for row in rows if row[3] != "pass"]
    say(f"{len(rows) - len(failed)} passed, {len(failed)} failed")
    return not failed


def main():
    parser = argparse.ArgumentParser(description="Synthesized unit netlists in simulation.")
    parser.add_argument("step", choices=("xcheck", "top", "top-build"))
    parser.add_argument("--results", type=Path, default=REPO / "syn" / "work" / "results" / "asap7")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--units", default=" ".join(UNITS))
    parser.add_argument("--variant", choices=("base", "pnr"), default="base",
                        help="netlists of make synth (base) or of the layout builds (pnr)")
    parser.add_argument("--whole", action="store_true", help="one top-level run with every unit as netlist")
    parser.add_argument("--dot-test", action="store_true", help="also the dot unit test on its netlist")
    args = parser.parse_args()
    args.results = args.results.resolve()

    if args.step == "xcheck":
        sys.exit(0 if run_xcheck(args) else 1)
    if args.step == "top":
        sys.exit(0 if run_top(args) else 1)
    sys.path[0:0] = [str(REPO / "dv")]
    modules = args.units.split()
    top_build(args.results, modules, args.build.resolve())


if __name__ == "__main__":
    main()
