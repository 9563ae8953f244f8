"""SymbiYosys proofs of burst accounting, completion, Store ordering and the LOAD progress bound in
the tile DMA."""

from pathlib import Path

import pytest

from formal.proof import prove

HERE = Path(__file__).resolve().parent

# Groups of invariants in the completion proofs. Each task proves its own group by k-induction
# and assumes the other groups one cycle earlier, so together they form one induction.
LOAD_DONE_GROUPS = (
    "shared", "main", "walk", "rows", "stages", "bounds", "tags", "beats", "lead", "tail",
)
STORE_DONE_GROUPS = ("shared", "main", "walk", "range", "tags")

# Proof file, task and the wall time after which it fails
PROOFS = {
    "load": ("ywm_tdma_load", None, 600),
    "store": ("ywm_tdma_store", None, 600),
    **{f"load_done_{group}": ("ywm_tdma_load_done", group, 300) for group in LOAD_DONE_GROUPS},
    **{f"store_done_{group}": ("ywm_tdma_store_done", group, 300) for group in STORE_DONE_GROUPS},
    "load_progress": ("ywm_tdma_load_progress", "bmc", 300),
    "load_progress_cover": ("ywm_tdma_load_progress", "cover", 300),
    "write_tags": ("ywm_tdma_write_tags", "prove", 120),
    "write_tags_cover": ("ywm_tdma_write_tags", "cover", 120),
}

KNOWN_ISSUES = {}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=True))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("proof", [_case(name) for name in PROOFS])
def test_formal_burst(proof):
    sby_name, task, time_limit = PROOFS[proof]
    prove(HERE / "burst", f"{sby_name}.sby", f"formal_{proof}", time_limit, task)
