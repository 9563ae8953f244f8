"""Runs one SymbiYosys proof and fails on anything but a complete proof."""

import os
import re
import shutil
import signal
import subprocess
import time
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))


def prove(folder, sby_file, name, time_limit, task=None):
    """Run sby_file, or one task of it, in folder and return its wall time in seconds.

    The proof runs in a process group of its own, so a time-out ends the solvers too. A
    time-out, an undecided or failed proof and a crash all fail the test. A task whose name
    starts with bmc is a bounded proof to the depth of its file, a task named cover must reach
    every cover statement within that depth, and any other must close by k-induction.
    """
    sby = shutil.which("sby")
    assert sby, "sby is not installed"
    workdir = BUILD / name
    start = time.monotonic()
    with subprocess.Popen(
        [sby, "-f", sby_file, "-d", str(workdir), *([task] if task else [])], cwd=folder, stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT, text=True, env={**os.environ, "TMPDIR": "/tmp"},
        start_new_session=True,
    ) as process:
        try:
            log, _ = process.communicate(timeout=time_limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            pytest.fail(f"{sby_file}: no result within {time_limit} s, which counts as a failure")
    seconds = time.monotonic() - start
    assert process.returncode == 0, log[-4000:]
    assert "DONE (PASS, rc=0)" in log, log[-4000:]
    if task and task.startswith("bmc"):
        # smtbmc reports "pass", abc "PASS"
        assert "returned pass" in log.lower(), log[-4000:]
    elif task == "cover":
        assert "Reached cover statement" in log, log[-4000:]
        assert "Unreached cover statement" not in log, log[-4000:]
    else:
        assert "successful proof by k-induction" in log, log[-4000:]
    cpu = re.search(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)
    assert cpu, log[-4000:]
    print(f"{sby_file} {task or ''}: passed in {seconds:.0f} s, {cpu.group(1)} s of process time")
    return seconds
