"""SymbiYosys proof of barrier phase and counts (k-induction, depth 2)."""

import os
import shutil
import subprocess
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))


def test_formal_bar():
    sby = shutil.which("sby")
    assert sby, "sby is not installed"
    workdir = BUILD / "formal_bar"
    result = subprocess.run(
        [sby, "-f", "ywm_bar.sby", "-d", str(workdir)],
        cwd=HERE / "bar", capture_output=True, text=True, timeout=1200,
        env={**os.environ, "TMPDIR": "/tmp"}, check=False,
    )
    log = result.stdout + result.stderr
    assert result.returncode == 0, log[-4000:]
    assert "DONE (PASS, rc=0)" in log, log[-4000:]
    assert "successful proof by k-induction" in log, log[-4000:]
