#!/usr/bin/env python3
import argparse
import json
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
OUT = Path(os.environ.get("YWM_BUILD", REPO / "build")) / "elab"
BUILDS = {
    "default": {},
    "no_sparse": {"EnSparse": 0},
    "no_fp4": {"EnFp4": 0},
    "no_fp8_out": {"EnFp8Out": 0},
}
JOB_MEMORY = 4 << 30  # an opc run peaks at 3.9 GB, a build at 2 GB
LATCHES = "t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*"

# opc and the 64 dot units are most of what Yosys reads. Each build reads them as black
# boxes, and each is read on its own once per parameter set that the builds instantiate.
# A black box cannot hide a loop as long as none of its outputs depends combinationally on
# one of its inputs, and the unit run proves that.
BLACK_BOXES = ("ywm_opc", "ywm_dot_unit")

# cmd drives the block's command and APB outputs. Its readies, free counts and interrupt depend
# on no input, and its APB response on no input but the barrier status, which bar registers.
PORT_PROOFS = {
    "ywm_cmd": ({}, [
        "select -assert-none w:cmd_ready_o w:cmd_free_o w:irq_o %u %u %cie* i:* %i",
        "select -assert-none w:apb_rsp_o %cie* w:apb_req_i w:cmd_valid_i w:cmd_data_i w:rst_ni "
        "%u %u %u %i",
    ]),
}

# Runs that read a module with SYNTHESIS defined, as the flow does. In the netlist the output of
# the reset synchronizer must be the Q of the last flop of a chain that rst_ni clears, with no
# logic between, so that a low pulse on rst_ni too short to clear the flops cannot end the
# reset of the units unsynchronized. The flops are mapped to single bits as synthesis maps
# them, so that each step of a cone search is one flop.
SYNTHESIS_PROOFS = {
    "ywm_rst_sync": ({"Stages": 2}, [
        "opt",
        "techmap",
        "splitnets",
        "opt_clean -purge",
        "select -assert-count 1 o:rst_no %ci1 t:$_DFF_PN0_ %i",
        "select -assert-count 2 o:rst_no %ci*:+$_DFF_PN0_[D,Q] t:$_DFF_PN0_ %i i:rst_ni %co1 %i",
        "select -assert-none o:* %cie* i:* %i",
    ]),
}


def script(name, top, params, boxed, checks=None, synthesis=False):
    overrides = " ".join(f"-G {param}={value}" for param, value in params.items())
    boxes = " ".join(f"--blackboxed-module {module}" for module in BLACK_BOXES if boxed)
    lines = [
        # Loops over the array and its lanes unroll well past the frontend's default limit.
        f"read_slang {'-D' if synthesis else '-U'} SYNTHESIS -D YWM_NO_ASSERT "
        f"--unroll-limit 1000000 --top {top} {overrides} {boxes} -f rtl/ywm_top.f",
        f"hierarchy -check -top {top}",
        "proc",
        # Loops through ports of two modules are only visible in one netlist.
        "flatten",
        f"tee -q -o {OUT / name}_inputs.txt select -list i:*",
        f"select -assert-none {LATCHES}",
        "check -nolatches -assert",
    ]
    if boxed:
        lines += ["select t:* t:$* %d", f"write_json -selected {OUT / name}_boxes.json",
                  "select -clear"]
    else:
        # The cone search stops at flip-flops and at any cell it cannot see through, so the
        # unit must hold no memory or unresolved instance. The outputs on an input's path
        # are listed ahead of the check that names the inputs.
        lines += ["select -assert-none t:* t:$* %d t:$mem* %u",
                  "select -list i:* %coe* o:* %i"]
        lines += checks or ["select -assert-none o:* %cie* i:* %i"]
    return "\n".join(lines + [
        # The frontend drives a net that nothing assigns with x, and it also leaves x on
        # multiplexer inputs as don't-care values. After unused logic is removed, an x
        # source that still drives a named net marks an undriven net. Don't-care values
        # only reach unnamed internal nets.
        "opt_expr -mux_undef",
        "setundef -anyseq",
        "opt_clean",
        "select -assert-none t:$anyseq %x:+[Y] w:* %i w:$* %d",
    ]) + "\n"


def yosys(name, text, timeout):
    """Run one script and return its failure messages, none on a pass."""
    (OUT / f"{name}.ys").write_text(text)
    log = OUT / f"{name}.log"
    log.unlink(missing_ok=True)
    start = time.monotonic()
    try:
        code = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(OUT / f"{name}.ys")],
                              cwd=REPO, env=dict(os.environ, TMPDIR="/tmp"),
                              capture_output=True, timeout=timeout, check=False).returncode
    except subprocess.TimeoutExpired:
        return [f"timed out after {timeout} s"]
    print(f"elab {name}: yosys exit {code} after {time.monotonic() - start:.0f} s", flush=True)
    return log.read_text(errors="replace").splitlines()[-20:] if code else []


def read_boxes(name):
    """Return {(module, parameters): {instance: inputs driven without x}} of a build."""
    boxes = {}
    for module in json.loads((OUT / f"{name}_boxes.json").read_text())["modules"].values():
        for instance, cell in module["cells"].items():
            driven = {port for port, bits in cell["connections"].items()
                      if cell["port_directions"].get(port) == "input"
                      and not {"x", "z"} & set(bits)}
            key = (cell["type"], tuple(sorted(cell["parameters"].items())))
            boxes.setdefault(key, {})[instance] = driven
    return boxes


def main():
    parser = argparse.ArgumentParser(description="Yosys elaboration check of every build")
    parser.add_argument("--jobs", type=int)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    shutil.rmtree(OUT, ignore_errors=True)
    OUT.mkdir(parents=True)
    memory = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES")
    jobs = args.jobs or max(1, min(len(os.sched_getaffinity(0)), memory // JOB_MEMORY))
    print(f"elab: {jobs} Yosys jobs", flush=True)

    with ThreadPoolExecutor(jobs) as pool:
        failures = dict(zip([f"build_{b}" for b in BUILDS], pool.map(
            lambda build: yosys(f"build_{build}", script(f"build_{build}", "ywm_top",
                                                         BUILDS[build], True), args.timeout),
            BUILDS)))
        boxes = {build: read_boxes(build) for build in failures if not failures[build]}

        # The instance carries every parameter of the unit, local ones included, as a bit
        # string, and the frontend takes them all back as overrides.
        units = sorted({key for found in boxes.values() for key in found if key[0] in BLACK_BOXES},
                       key=lambda key: (BLACK_BOXES.index(key[0]), key[1]))
        names = {key: f"unit_{key[0]}_{index}" for index, key in enumerate(units)}
        failures.update(zip(names.values(), pool.map(
            lambda key: yosys(names[key], script(names[key], key[0], {
                param: f"{len(bits)}'b{bits}" for param, bits in key[1]}, False), args.timeout),
            units)))
        failures.update(zip([f"ports_{module}" for module in PORT_PROOFS], pool.map(
            lambda module: yosys(f"ports_{module}", script(f"ports_{module}", module,
                                                           PORT_PROOFS[module][0], False,
                                                           PORT_PROOFS[module][1]),
                                 args.timeout),
            PORT_PROOFS)))
        failures.update(zip([f"synthesis_{module}" for module in SYNTHESIS_PROOFS], pool.map(
            lambda module: yosys(f"synthesis_{module}", script(
                f"synthesis_{module}", module, SYNTHESIS_PROOFS[module][0], False,
                SYNTHESIS_PROOFS[module][1], synthesis=True), args.timeout),
            SYNTHESIS_PROOFS)))

    # BLACK-BOX INPUTS
    # An input left open or tied to x would have been an undriven net of the flattened build.
    for build, found in boxes.items():
        for key, instances in found.items():
            if key[0] not in BLACK_BOXES:
                failures[build].append(f"unexpected instance of {key[0]}")
                continue
            inputs = OUT / f"{names[key]}_inputs.txt"
            ports = {line.split("/")[-1] for line in inputs.read_text().split()} \
                if inputs.exists() else {"(unknown, the unit run failed)"}
            failures[build] += [f"undriven: {instance}.{port}" for instance, driven in
                                sorted(instances.items()) for port in sorted(ports - driven)]

    for name, messages in failures.items():
        print(f"elab {name}: {'FAIL' if messages else 'pass'}")
        print("".join(f"  {message}\n" for message in messages), end="")
    print(f"elab logs and scripts in {OUT}")
    failed = sum(bool(messages) for messages in failures.values())
    print(f"{len(failures) - failed} passed, {failed} failed")
    return 1 if failed or len(failures) <= len(BUILDS) else 0


if __name__ == "__main__":
    sys.exit(main())
