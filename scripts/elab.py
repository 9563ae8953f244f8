#!/usr/bin/env python3
"""Yosys elaboration check of every shipped build: no latch, loop, undriven or multiply driven net."""

import argparse
import os
import re
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]

BUILDS = {
    "default": {},
    "no_sparse": {"EnSparse": 0},
    "no_fp4": {"EnFp4": 0},
    "no_fp8_out": {"EnFp8Out": 0},
}

# Memory shares: a full-size build peaks at about 11.5 GB in Yosys and the
# build without sparsity at about 7 GB, so two full-size builds are never
# run side by side on a 24 GB machine.
SHARES = {"no_sparse": 1}
FULL_SHARE = 2
MEMORY_SHARES = 3

LATCH_CELLS = "t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*"

# Every line of the check pass that names a problem starts with one of these.
PROBLEM_PATTERNS = (
    re.compile(r"found logic loop", re.IGNORECASE),
    re.compile(r"multiple conflicting drivers", re.IGNORECASE),
    re.compile(r"is used but has no driver", re.IGNORECASE),
    re.compile(r"latch", re.IGNORECASE),
)


def yosys_script(filelist, top, params, undriven_list):
    overrides = " ".join(f"-G {name}={value}" for name, value in params.items())
    return "\n".join([
        # Loops over the array and its lanes unroll well past the frontend's default limit.
        f"read_slang -U SYNTHESIS -D YWM_NO_ASSERT --unroll-limit 1000000 --top {top} {overrides}"
        f" -f {filelist}",
        f"hierarchy -check -top {top}",
        "proc",
        # Loops through ports of two modules are only visible in one netlist.
        "flatten",
        "log ELAB-MARK latches",
        f"select -count {LATCH_CELLS}",
        "log ELAB-MARK check",
        "check -nolatches",
        # The frontend drives a net that nothing assigns with x, and it also
        # leaves x on multiplexer inputs as don't-care values. After unused
        # logic is removed, an x source that still drives a named net marks an
        # undriven net; don't-care values only reach unnamed internal nets.
        "log ELAB-MARK undriven",
        "opt_expr -mux_undef",
        "setundef -anyseq",
        "opt_clean",
        f"tee -q -o {undriven_list} select -list t:$anyseq %x:+[Y] w:* %i",
        "log ELAB-MARK done",
    ]) + "\n"


def parse_log(text):
    """Return (latch count, check problem count, problem lines) or raise ValueError."""
    latch = re.search(r"ELAB-MARK latches\s*\n(?:.*\n)*?\s*(\d+) objects\.", text)
    check = re.search(r"Found and reported (\d+) problems\.", text)
    if "ELAB-MARK done" not in text or latch is None or check is None:
        raise ValueError("yosys output is incomplete or not understood")
    check_part = text[text.index("ELAB-MARK check"):text.index("ELAB-MARK undriven")]
    problems = [line.strip() for line in check_part.splitlines()
                if line.startswith("Warning:") or any(p.search(line) for p in PROBLEM_PATTERNS)]
    return int(latch.group(1)), int(check.group(1)), problems


def run_build(name, params, filelist, top, outdir, timeout):
    outdir.mkdir(parents=True, exist_ok=True)
    script = outdir / f"elab_{name}.ys"
    log = outdir / f"elab_{name}.log"
    undriven_list = outdir / f"elab_{name}_undriven.txt"
    script.write_text(yosys_script(filelist, top, params, undriven_list))
    for stale in (log, undriven_list):
        stale.unlink(missing_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)], cwd=REPO,
                                env=env, capture_output=True, text=True, timeout=timeout,
                                check=False)
    except subprocess.TimeoutExpired:
        return name, False, [f"yosys timed out after {timeout} s"]
    text = log.read_text(errors="replace") if log.exists() else ""
    if result.returncode != 0:
        errors = [line for line in (text + result.stderr).splitlines() if "ERROR" in line]
        return name, False, [f"yosys exited with {result.returncode}"] + errors[-5:]
    try:
        latches, problems, lines = parse_log(text)
    except ValueError as error:
        return name, False, [str(error)]
    if not undriven_list.exists():
        return name, False, ["undriven net list missing"]
    undriven = [net for net in undriven_list.read_text().split()
                if not net.split("/", 1)[-1].startswith("$")]
    messages = []
    warnings = [line for line in text.splitlines() if ": warning: " in line]
    if warnings:
        messages.append(f"note: {len(warnings)} frontend warnings, for example")
        messages += [f"  {line}" for line in warnings[:3]]
    if undriven:
        messages.append(f"{len(undriven)} undriven nets")
        lines += [f"undriven: {net}" for net in undriven]
    if latches:
        messages.append(f"{latches} latch cells")
    if problems:
        messages.append(f"{problems} problems reported by check")
    messages += lines[:20]
    return name, not latches and not problems and not lines and not undriven, messages


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", default="rtl/ywm_top.f")
    parser.add_argument("--top", default="ywm_top")
    parser.add_argument("--builds", nargs="*", default=list(BUILDS))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    unknown = [b for b in args.builds if b not in BUILDS]
    if unknown:
        parser.error(f"unknown builds: {' '.join(unknown)}")
    outdir = Path(os.environ.get("YWM_BUILD", REPO / "build")) / "elab"

    free = [MEMORY_SHARES]
    room = threading.Condition()

    def limited(build):
        share = min(SHARES.get(build, FULL_SHARE), MEMORY_SHARES)
        with room:
            room.wait_for(lambda: free[0] >= share)
            free[0] -= share
        try:
            return run_build(build, BUILDS[build], args.filelist, args.top, outdir, args.timeout)
        finally:
            with room:
                free[0] += share
                room.notify_all()

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(limited, args.builds))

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
