"""SymbiYosys proofs of burst accounting and completion in the tile DMA."""

from pathlib import Path

import pytest

from formal.proof import prove

HERE = Path(__file__).resolve().parent

# Proof file, task and the wall time after which it fails
PROOFS = {
    "load": ("ywm_tdma_load", None, 600),
    "store": ("ywm_tdma_store", None, 600),
    "load_done_bmc": ("ywm_tdma_load_done", "bmc", 1200),
    "store_done_bmc": ("ywm_tdma_store_done", "bmc", 1200),
    "load_done_induction": ("ywm_tdma_load_done", "prove", 900),
    "store_done_induction": ("ywm_tdma_store_done", "prove", 900),
}

KNOWN_ISSUES = {
    "load_done_induction": "the induction step of the LOAD completion proof is not decided "
                           "within its time limit",
    "store_done_induction": "the induction step of the STORE completion proof is not decided "
                            "within its time limit",
}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=True))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("proof", [_case(name) for name in PROOFS])
def test_formal_burst(proof):
    sby_name, task, time_limit = PROOFS[proof]
    prove(HERE / "burst", f"{sby_name}.sby", f"formal_{proof}", time_limit, task)
