"""SymbiYosys proofs of read and write burst accounting in the tile DMA (k-induction)."""

import os
import shutil
import subprocess
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))


@pytest.mark.parametrize("engine", ["load", "store"])
def test_formal_burst(engine):
    sby = shutil.which("sby")
    assert sby, "sby is not installed"
    workdir = BUILD / f"formal_burst_{engine}"
    result = subprocess.run(
        [sby, "-f", f"ywm_tdma_{engine}.sby", "-d", str(workdir)],
        cwd=HERE / "burst", capture_output=True, text=True, timeout=600,
        env={**os.environ, "TMPDIR": "/tmp"}, check=False,
    )
    log = result.stdout + result.stderr
    assert result.returncode == 0, log[-4000:]
    assert "DONE (PASS, rc=0)" in log, log[-4000:]
    assert "successful proof by k-induction" in log, log[-4000:]
