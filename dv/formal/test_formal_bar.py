"""SymbiYosys proof of barrier phase and counts (k-induction, depth 2)."""

from pathlib import Path

from formal.proof import prove

HERE = Path(__file__).resolve().parent


def test_formal_bar():
    prove(HERE / "bar", "ywm_bar.sby", "formal_bar", 1200)
