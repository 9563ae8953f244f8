#!/usr/bin/env python3
"""Yosys elaboration check of every shipped build: no latch, loop, undriven or multiply driven net."""

import argparse
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]

BUILDS = {
    "default": {},
    "no_sparse": {"EnSparse": 0},
    "no_fp4": {"EnFp4": 0},
    "no_fp8_out": {"EnFp8Out": 0},
}

# opc and the 64 dot units are most of what Yosys reads. Each build reads them
# as black boxes, and each is read on its own once per parameter set that the
# builds instantiate. A black box cannot hide a loop as long as none of its
# outputs depends combinationally on one of its inputs, and the unit run
# proves that. The longer unit run comes first.
BLACK_BOXES = ("ywm_opc", "ywm_dot_unit")

LATCH_CELLS = "t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*"

# Every line of the check pass that names a problem starts with one of these.
PROBLEM_PATTERNS = (
    re.compile(r"found logic loop", re.IGNORECASE),
    re.compile(r"multiple conflicting drivers", re.IGNORECASE),
    re.compile(r"is used but has no driver", re.IGNORECASE),
    re.compile(r"latch", re.IGNORECASE),
)


def yosys_script(filelist, top, params, outputs, boxes=()):
    overrides = " ".join(f"-G {name}={value}" for name, value in params.items())
    black_boxes = " ".join(f"--blackboxed-module {name}" for name in boxes)
    lines = [
        # Loops over the array and its lanes unroll well past the frontend's default limit.
        f"read_slang -U SYNTHESIS -D YWM_NO_ASSERT --unroll-limit 1000000 --top {top}"
        f" {overrides} {black_boxes} -f {filelist}",
        f"hierarchy -check -top {top}",
        "proc",
        # Loops through ports of two modules are only visible in one netlist.
        "flatten",
        "log ELAB-MARK latches",
        f"select -count {LATCH_CELLS}",
        "log ELAB-MARK check",
        "check -nolatches",
    ]
    if boxes:
        lines += [
            "log ELAB-MARK boxes",
            "select t:* t:$* %d",
            f"write_json -selected {outputs['boxes']}",
            "select -clear",
        ]
    else:
        # The cone search stops at flip-flops and at any cell it cannot see
        # through, so the unit must hold no memory or unresolved instance.
        lines += [
            "log ELAB-MARK opaque",
            "select -count t:* t:$* %d t:$mem* %u",
            "log ELAB-MARK paths",
            f"tee -q -o {outputs['ports']} select -list i:*",
            f"tee -q -o {outputs['inputs']} select -list o:* %cie* i:* %i",
            f"tee -q -o {outputs['outputs']} select -list i:* %coe* o:* %i",
        ]
    return "\n".join(lines + [
        # The frontend drives a net that nothing assigns with x, and it also
        # leaves x on multiplexer inputs as don't-care values. After unused
        # logic is removed, an x source that still drives a named net marks an
        # undriven net; don't-care values only reach unnamed internal nets.
        "log ELAB-MARK undriven",
        "opt_expr -mux_undef",
        "setundef -anyseq",
        "opt_clean",
        f"tee -q -o {outputs['undriven']} select -list t:$anyseq %x:+[Y] w:* %i",
        "log ELAB-MARK done",
    ]) + "\n"


def section(text, mark):
    start = text.index(f"ELAB-MARK {mark}")
    end = text.find("ELAB-MARK", start + 1)
    return text[start:end]


def count(text, mark):
    found = re.search(r"^\s*(\d+) objects\.", section(text, mark), re.MULTILINE)
    if found is None:
        raise ValueError(f"no count after mark {mark}")
    return int(found.group(1))


def read_list(path):
    return [name.split("/", 1)[-1] for name in path.read_text().split()]


def read_boxes(path):
    """Return {(module, ((parameter, bits), ...)): {instance: inputs driven without x}}."""
    boxes = {}
    for module in json.loads(path.read_text())["modules"].values():
        for name, cell in module["cells"].items():
            if cell["type"] not in BLACK_BOXES:
                raise ValueError(f"unexpected instance {name} of {cell['type']}")
            key = (cell["type"], tuple(sorted(cell["parameters"].items())))
            driven = {port for port, bits in cell["connections"].items()
                      if cell["port_directions"].get(port) == "input"
                      and not {"x", "z"} & set(bits)}
            boxes.setdefault(key, {})[name] = driven
    return boxes


def run_yosys(name, script_text, outdir, outputs, timeout):
    """Run one script and return (log text, seconds, failure) with failure None on success."""
    script = outdir / f"elab_{name}.ys"
    log = outdir / f"elab_{name}.log"
    script.write_text(script_text)
    for stale in [log, *outputs.values()]:
        stale.unlink(missing_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)], cwd=REPO,
                                env=env, capture_output=True, text=True, timeout=timeout,
                                check=False)
    except subprocess.TimeoutExpired:
        return "", timeout, [f"yosys timed out after {timeout} s"]
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace") if log.exists() else ""
    if result.returncode != 0:
        errors = [line for line in (text + result.stderr).splitlines() if "ERROR" in line]
        return text, seconds, [f"yosys exited with {result.returncode}"] + errors[-5:]
    missing = [path.name for path in outputs.values() if not path.exists()]
    if missing:
        return text, seconds, [f"missing output {' '.join(missing)}"]
    return text, seconds, None


def judge(text, marks, outputs, seconds):
    """Return the messages and whether the log shows a clean design, or raise ValueError."""
    if any(f"ELAB-MARK {mark}" not in text for mark in marks):
        raise ValueError("yosys output is incomplete or not understood")
    check = re.search(r"Found and reported (\d+) problems\.", section(text, "check"))
    if check is None:
        raise ValueError("check pass result not found")
    problems = int(check.group(1))
    lines = [line.strip() for line in section(text, "check").splitlines()
             if line.startswith("Warning:") or any(p.search(line) for p in PROBLEM_PATTERNS)]
    latches = count(text, "latches")
    opaque = count(text, "opaque") if "opaque" in marks else 0
    undriven = [net for net in read_list(outputs["undriven"]) if not net.startswith("$")]
    lines += [f"undriven: {net}" for net in undriven]

    peak = re.search(r"MEM: ([\d.]+) MB peak", text)
    messages = [f"{seconds:.0f} s, {peak.group(1) if peak else 'unknown'} MB peak"]
    warnings = [line for line in text.splitlines() if ": warning: " in line]
    if warnings:
        messages.append(f"note: {len(warnings)} frontend warnings, for example")
        messages += [f"  {line}" for line in warnings[:3]]
    if undriven:
        messages.append(f"{len(undriven)} undriven nets")
    if latches:
        messages.append(f"{latches} latch cells")
    if problems:
        messages.append(f"{problems} problems reported by check")
    if opaque:
        messages.append(f"{opaque} memories or instances hide paths from the cone search")
    messages += lines[:20]
    return messages, not latches and not problems and not lines and not opaque


def check_build(build, filelist, top, outdir, timeout):
    outputs = {"boxes": outdir / f"elab_{build}_boxes.json",
               "undriven": outdir / f"elab_{build}_undriven.txt"}
    script = yosys_script(filelist, top, BUILDS[build], outputs, BLACK_BOXES)
    text, seconds, failure = run_yosys(build, script, outdir, outputs, timeout)
    if failure:
        return False, failure, {}
    marks = ("latches", "check", "boxes", "undriven", "done")
    try:
        messages, passed = judge(text, marks, outputs, seconds)
        boxes = read_boxes(outputs["boxes"])
    except ValueError as error:
        return False, [str(error)], {}
    return passed, messages, boxes


def check_unit(module, params, index, filelist, outdir, timeout):
    """Return (passed, messages, input ports or None)."""
    name = f"{module}_{index}"
    outputs = {key: outdir / f"elab_{name}_{key}.txt"
               for key in ("ports", "inputs", "outputs", "undriven")}
    # The instance carries every parameter of the unit, local ones included,
    # as a bit string, and the frontend takes them all back as overrides.
    overrides = {param: f"{len(bits)}'b{bits}" for param, bits in params}
    script = yosys_script(filelist, module, overrides, outputs)
    text, seconds, failure = run_yosys(name, script, outdir, outputs, timeout)
    if failure:
        return False, failure, None
    marks = ("latches", "check", "opaque", "paths", "undriven", "done")
    try:
        messages, passed = judge(text, marks, outputs, seconds)
    except ValueError as error:
        return False, [str(error)], None
    inputs = read_list(outputs["inputs"])
    if inputs:
        messages.append(f"outputs {' '.join(read_list(outputs['outputs']))} depend"
                        f" combinationally on inputs {' '.join(inputs)}, so a black box"
                        " of this unit can hide a loop")
        passed = False
    return passed, messages, read_list(outputs["ports"])


def labels(units):
    """Name each parameter set by the parameters that tell it apart from the others."""
    names = {}
    for module, params in units:
        values = [dict(other) for other_module, other in units if other_module == module]
        varying = [name for name, _ in params if len({v.get(name) for v in values}) > 1]
        names[(module, params)] = " ".join(
            [module] + [f"{name}={int(bits, 2) if set(bits) <= set('01') else bits}"
                        for name, bits in params if name in varying])
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", default="rtl/ywm_top.f")
    parser.add_argument("--top", default="ywm_top")
    parser.add_argument("--builds", nargs="*", default=list(BUILDS))
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    unknown = [b for b in args.builds if b not in BUILDS]
    if unknown:
        parser.error(f"unknown builds: {' '.join(unknown)}")
    outdir = Path(os.environ.get("YWM_BUILD", REPO / "build")) / "elab"
    outdir.mkdir(parents=True, exist_ok=True)

    # The parameter sets of the black boxes are known once the builds are read.
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        builds = list(pool.map(
            lambda build: check_build(build, args.filelist, args.top, outdir, args.timeout),
            args.builds))
        units = sorted({key for _, _, boxes in builds for key in boxes},
                       key=lambda key: (BLACK_BOXES.index(key[0]), key[1]))
        unit_results = dict(zip(units, pool.map(
            lambda item: check_unit(*item[1], item[0], args.filelist, outdir, args.timeout),
            enumerate(units))))

    names = labels(units)
    results = []
    for build, (passed, messages, boxes) in zip(args.builds, builds):
        for key, instances in sorted(boxes.items()):
            messages.append(f"{len(instances)} x {names[key]} read as black boxes")
            ports = unit_results[key][2]
            if ports is None:
                messages.append(f"inputs of {names[key]} unknown, its unit run failed")
                passed = False
                continue
            for instance, driven in sorted(instances.items()):
                for port in sorted(set(ports) - driven):
                    messages.append(f"undriven: {instance}.{port}")
                    passed = False
        results.append((f"build {build}", passed, messages))
    results += [(f"unit {names[key]}", passed, messages)
                for key, (passed, messages, _) in unit_results.items()]

    failed = 0
    for name, passed, messages in results:
        print(f"elab {name}: {'pass' if passed else 'FAIL'}")
        for message in messages:
            print(f"  {message}")
        failed += not passed
    print(f"elab logs in {outdir}")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
