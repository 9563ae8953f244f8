"""SymbiYosys proofs that take longer than make formal allows, run by make formal-long."""

from pathlib import Path

import pytest

from formal.proof import prove

HERE = Path(__file__).resolve().parent

# Proof file, task and the wall time after which it fails
PROOFS = {
    "load_progress_retire": ("ywm_tdma_load_progress", "bmc_retire", 1800),
}

KNOWN_ISSUES = {}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=True))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("proof", [_case(name) for name in PROOFS])
def test_formal_long(proof):
    folder, task, time_limit = PROOFS[proof]
    prove(HERE / "burst", f"{folder}.sby", f"formal_{proof}", time_limit, task)
