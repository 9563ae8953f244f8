"""Equivalence proofs of surviving mutants: eqy compares each module with its mutated copy."""

import csv
import os
import shutil
import subprocess
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
SOURCES = ["rtl/include/ywm_assert.svh", "rtl/pkg/ywm_pkg.sv", "rtl/tdma/ywm_tdma_pkg.sv"]

# Mutant id and the eqy setup that proves it
PROOFS = {1: "ywm_tdma_walker.eqy", 8: "ywm_tdma_cutter.eqy", 15: "ywm_tdma_cutter.eqy"}


def table_row(ident):
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t"):
        if int(row["id"]) == ident:
            return row
    raise AssertionError(f"mutant {ident} is not in the table")


def mutated_copy(row, target):
    """Write the row's file with its line replaced, found by its text if the line has moved."""
    lines = (REPO / row["file"]).read_text().splitlines()
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        assert len(matches) == 1, f"line of mutant {row['id']} not found in {row['file']}"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")


@pytest.mark.parametrize("ident", sorted(PROOFS))
def test_mutant_equivalence(ident):
    eqy = shutil.which("eqy")
    assert eqy, "eqy is not installed"
    row = table_row(ident)
    work = BUILD / "mutant_equivalence" / str(ident)
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        (work / side).mkdir(parents=True)
        for source in SOURCES + [row["file"]]:
            shutil.copy(REPO / source, work / side)
    mutated_copy(row, work / "gate" / Path(row["file"]).name)

    result = subprocess.run([eqy, "-j", "4", "-d", "proof", str(HERE / PROOFS[ident])], cwd=work,
                            capture_output=True, text=True, timeout=3600,
                            env={**os.environ, "TMPDIR": "/tmp"}, check=False)
    log = result.stdout + result.stderr
    assert result.returncode == 0, log[-4000:]
    assert "DONE (PASS, rc=0)" in log, log[-4000:]
