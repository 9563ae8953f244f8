"""Synthesized netlists of the block in simulation: the whole block if it fits, else the largest parts that do."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

# Icarus Verilog 13 with the ASAP7 RVT cell models, per cell of a synthesized netlist,
# measured on bar (41,473 cells), tdma (127,418) and tmem (186,411): compile 10.0 to
# 12.3 KiB and run 3.5 to 4.7 KiB. The larger figures are used.
COMPILE_KIB_PER_CELL = 12.3
RUN_KIB_PER_CELL = 4.7

CELL = re.compile(r"^\s+[A-Za-z0-9_]+_ASAP7_75t_R\s")
MACRO = re.compile(r"^\s+(fakeram_256x128|fakeregfile_128x64)\s")
DOT_INSTANCE = re.compile(r"^\s+ywm_dot_unit\s")
MACRO_MODELS = [HERE / "fakeram_256x128.v", HERE / "fakeregfile_128x64.v"]
VERILATOR_FLOPS = HERE / "asap7_dff_verilator.v"

# The array sets these two on every dot unit, and the synthesized unit has no
# parameters left.
DOT_PARAMETERS = {"EnSparse": 1, "EnFp4": 1}

# Cases of the dot unit test run on the netlist. The accuracy cases take about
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


def cell_models():
    flow = os.environ.get("FLOW_HOME", "")
    folder = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v"))
    if not flow or not models:
        sys.exit("netlist-top: FAIL, no ASAP7 cell models, FLOW_HOME is not set")
    return models + [folder / "empty.v"]


def count(path):
    cells = macros = dot_units = 0
    with open(path) as netlist:
        for line in netlist:
            if CELL.match(line):
                cells += 1
            elif MACRO.match(line):
                macros += 1
            elif DOT_INSTANCE.match(line):
                dot_units += 1
    return cells, macros, dot_units


def gib(cells, kib_per_cell):
    return cells * kib_per_cell / 2**20


def icarus(name, build, sources, log):
    """Compile and run one testbench, and return True when it printed its pass line."""
    binary = build / f"{name}.vvp"
    with open(log, "w") as handle:
        compiled = subprocess.run(
            ["/usr/bin/time", "-v", "iverilog", "-g2012", "-o", str(binary),
             "-I", str(REPO / "rtl" / "include"), *map(str, sources)],
            stdout=handle, stderr=subprocess.STDOUT, cwd=REPO)
        if compiled.returncode != 0:
            handle.flush()
            print(f"netlist-top: {name} FAIL, Icarus did not compile it")
            print("\n".join(Path(log).read_text().splitlines()[-25:]))
            return False
        subprocess.run(["/usr/bin/time", "-v", "vvp", "-n", str(binary)],
                       stdout=handle, stderr=subprocess.STDOUT, cwd=REPO)
    text = Path(log).read_text()
    for line in text.splitlines():
        if line.startswith("netlist-top:"):
            print(line)
    peaks = re.findall(r"Maximum resident set size \(kbytes\): (\d+)", text)
    times = re.findall(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    for step, peak, wall in zip(("compile", "run"), peaks, times):
        print(f"netlist-top: {name} {step} peak {int(peak) / 2**20:.2f} GiB, wall time {wall}")
    return re.search(rf"^netlist-top: {name} pass$", text, re.MULTILINE) is not None


def dot_netlist(source, target):
    """Copy the dot unit netlist with the array's parameters declared, unused."""
    text = source.read_text()
    header = "module ywm_dot_unit("
    if text.count(header) != 1:
        sys.exit(f"netlist-top: FAIL, {source} does not hold exactly one ywm_dot_unit")
    declared = ",\n".join(f"  parameter {name} = {value}" for name, value in DOT_PARAMETERS.items())
    check = " || ".join(f"{name} != {value}" for name, value in DOT_PARAMETERS.items())
    text = text.replace(header, f"module ywm_dot_unit #(\n{declared}\n) (", 1)
    end = text.index("endmodule")
    text = (text[:end] + f'  initial if ({check}) $fatal(1, "netlist-top: the dot unit netlist '
            f'has only its default build");\n' + text[end:])
    # an unchanged copy keeps its time stamp, so the Verilator build stays up to date
    if not target.exists() or target.read_text() != text:
        target.write_text(text)


def whole_block(results, build, dot, models):
    """The whole-block netlist from unknown state through reset."""
    block = results / "ywm_top" / "hier" / "ywm_top_block.v"
    sources = [REPO / "rtl" / "pkg" / "ywm_pkg.sv", HERE / "ywm_top_xcheck_tb.sv", block, dot,
               *MACRO_MODELS, *models]
    return icarus("ywm_top", build, sources, build / "ywm_top.log")


def tdma_xcheck(results, build, models):
    """tdma alone from unknown state through reset, for the AXI valids and readys."""
    sources = [REPO / "rtl" / "pkg" / "ywm_pkg.sv", HERE / "ywm_tdma_xcheck_tb.sv",
               results / "ywm_tdma" / "base" / "1_2_yosys.v", *models]
    return icarus("ywm_tdma", build, sources, build / "ywm_tdma.log")


def verilator_models(models, netlist):
    """The cell models for Verilator: the platform's, with its flip-flops replaced by ours.

    Fails when the netlist holds a sequential cell that has no replacement.
    """
    sequential = [path for path in models if "_SEQ_" in path.name]
    names = set(re.findall(r"^module (\w+)", "".join(p.read_text() for p in sequential), re.MULTILINE))
    replaced = set(re.findall(r"^module (\w+)", VERILATOR_FLOPS.read_text(), re.MULTILINE))
    used = set(re.findall(r"^\s+(\w+_ASAP7_75t_R)\s", netlist.read_text(), re.MULTILINE))
    missing = (used & names) - replaced
    if missing:
        sys.exit(f"netlist-top: FAIL, no Verilator model of {', '.join(sorted(missing))}")
    return [path for path in models if path not in sequential] + [VERILATOR_FLOPS]


def dot_test(build, dot, models):
    """Cases of the dot unit test on one synthesized dot unit behind the RTL opc.

    It runs in Verilator, because Icarus 13 stops on the RTL of opc and of the dot
    array. The case names and their checks are those of the dot unit test.
    """
    models = verilator_models(models, dot)
    sys.path[0:0] = [str(REPO / "dv"), str(REPO / "dv" / "unit" / "dot")]
    from cocotb_tools.runner import get_results

    from common.ywm_build import build as verilate
    from common.ywm_build import run

    name = "dot_netlist"
    sources = [REPO / "rtl" / "dot" / "ywm_dot_array.sv", REPO / "dv" / "unit" / "dot" / "ywm_dot_tb.sv",
               dot, *models]
    runner = verilate(name, "ywm_dot_tb", ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/opc/ywm_opc.f"],
                      extra_sources=sources, parameters={"Rows": 1, "Cols": 1}, ports_only=True,
                      coverage=False, log_file=build / "dot_netlist_build.log")
    passed = True
    for module, testcase in DOT_CASES:
        directory = run(runner, name, "ywm_dot_tb", module, REPO / "dv" / "unit" / "dot",
                        testcase=testcase, seed=1)
        tests, failed = get_results(directory / "results.xml")
        result = "pass" if tests > 0 and failed == 0 else "FAIL"
        passed = passed and result == "pass"
        print(f"netlist-top: dot unit netlist, {testcase}: {result}")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", type=Path, default=REPO / "syn" / "work" / "results" / "asap7")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--memory-gib", type=float, default=3.0,
                        help="memory that the simulation may take")
    args = parser.parse_args()

    results = args.results.resolve()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    models = cell_models()
    block_netlist = results / "ywm_top" / "hier" / "ywm_top_block.v"
    dot_source = results / "ywm_dot_unit" / "base" / "1_2_yosys.v"
    for path in (block_netlist, dot_source, results / "ywm_tdma" / "base" / "1_2_yosys.v"):
        if not path.exists():
            sys.exit(f"netlist-top: FAIL, {path} is missing, run make synth first")

    # SIZE
    block_cells, block_macros, dot_units = count(block_netlist)
    dot_cells, _, _ = count(dot_source)
    if dot_units == 0:
        sys.exit("netlist-top: FAIL, the block netlist instances no dot unit")
    cells = block_cells + dot_units * dot_cells
    compile_gib = gib(cells, COMPILE_KIB_PER_CELL)
    run_gib = gib(cells, RUN_KIB_PER_CELL)
    print(f"netlist-top: whole block {cells:,} cells ({block_cells:,} outside the dot units, "
          f"{dot_units} dot units of {dot_cells:,}) and {block_macros} RAM macros")
    print(f"netlist-top: Icarus needs about {compile_gib:.0f} GiB to compile it and {run_gib:.0f} GiB "
          f"to run it, against {args.memory_gib:g} GiB")

    # Not named after the module, because a hierarchical build of the netlist
    # took over 10 GB in Verilator.
    dot = build / "ywm_dot_unit_netlist.v"
    dot_netlist(dot_source, dot)
    if compile_gib <= args.memory_gib:
        passed = whole_block(results, build, dot, models)
    else:
        print("netlist-top: whole block NOT RUN from unknown state, out of memory, tdma alone instead")
        passed = tdma_xcheck(results, build, models)
    passed = dot_test(build, dot, models) and passed

    # The requirement is the whole netlist in both runs, so a part alone never passes.
    print("netlist-top: FAIL, no top-level test ran on a netlist" if passed else "netlist-top: FAIL")
    sys.exit(1)


if __name__ == "__main__":
    main()
