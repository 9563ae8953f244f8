"""Unbounded equivalence proofs of the mutants that no simulation can kill."""

import json
import os
import re
import shutil
import subprocess
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
PACKAGE = "rtl/pkg/ywm_pkg.sv"
INCLUDE = "rtl/include"
SUFFIX = "_mutant"

# The miter of the mutated module and its original asserts every register and every output
# equal in both copies.
#   id: (module, parameters)
MUTANTS = {
    # The clamp of the tile memory range gives 16'hFFFF for an end of 16'hFFFF either way.
    1: ("ywm_tdma_walker", ""),
}

# Register correspondence (scorr) merges the unchanged logic of the two copies before PDR.
# The walker's digit-serial multiplies defeat it, so row 1 is proved by k-induction instead:
# its miter compares every register, which makes the assertions inductive after two steps.
ENGINES = {1: "smtbmc bitwuzla"}

# Flops start at zero, which loses nothing: reset is asserted in the first cycle, and after
# async2sync the reset values are seen in that cycle whatever the flops hold.
SBY = """[options]
mode prove
depth 2
timeout 600

[engines]
{engine}

[script]
read_slang -DYWM_NO_ASSERT -I {include} {sources} --top ywm_mutant_miter
prep -top ywm_mutant_miter
async2sync
zinit -all
dffunmap
"""


def table_row(mutant_id):
    for text in TABLE.read_text().splitlines():
        fields = text.split("\t")
        if text.startswith("#") or fields[0] != str(mutant_id):
            continue
        assert len(fields) == len(COLUMNS), f"malformed row: {text}"
        return dict(zip(COLUMNS, fields))
    raise AssertionError(f"mutant {mutant_id} is not in {TABLE.name}")


def apply_row(text, row):
    """Apply the row's fault, finding its line by text if the line has moved."""
    lines = text.splitlines()
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        assert len(matches) == 1, f"line of mutant {row['id']} not found: {row['old']}"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    return "\n".join(lines) + "\n"


def yosys(script, workdir):
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=workdir, capture_output=True,
                            text=True, timeout=600, env={**os.environ, "TMPDIR": "/tmp"},
                            check=False)
    assert result.returncode == 0, (result.stdout + result.stderr)[-4000:]


def design_facts(workdir, gold, top):
    """Return the ports of the module and the hierarchical names of its registers."""
    sources = " ".join([PACKAGE] + gold)
    yosys(f"read_slang -DYWM_NO_ASSERT -I {INCLUDE} {sources} --top {top}; proc; "
          f"write_json {workdir / 'design.json'}", REPO)
    module = json.loads((workdir / "design.json").read_text())["modules"][top]
    ports = [(name, port["direction"], len(port["bits"]))
             for name, port in module["ports"].items()]

    state_bits = set()
    for cell in module["cells"].values():
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            state_bits.update(b for b in cell["connections"]["Q"] if isinstance(b, int))
    registers = set()
    for name, net in module["netnames"].items():
        bits = net["bits"]
        if net.get("hide_name") or not bits or not all(b in state_bits for b in bits):
            continue
        registers.add(net.get("attributes", {}).get("hdlname", name).replace(" ", "."))
    return ports, sorted(registers)


def miter(ports, registers, mutant, enums):
    """Two copies of the module on shared inputs, with every output and register compared."""
    top, parameters = mutant
    lines = ["// Original and mutated module driven by the same inputs.",
             "module ywm_mutant_miter (", "    input logic clk_i,", "    input logic rst_ni,"]
    inputs = [(n, w) for n, d, w in ports if d == "input" and n not in ("clk_i", "rst_ni")]
    outputs = [(n, w) for n, d, w in ports if d == "output"]
    lines += [f"    input logic [{w - 1}:0] {n}," for n, w in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    for copy in ("gold", "gate"):
        lines += [f"  logic [{w - 1}:0] {copy}_{n};" for n, w in outputs]
    lines.append("")

    # CHECKED DESIGNS
    for module, copy in ((top, "gold"), (top + SUFFIX, "gate")):
        connections = [f"      .{n}({n})" if n not in enums else
                       f"      .{n}(ywm_pkg::{enums[n]}'({n}))" for n, d, _ in ports if d == "input"]
        connections += [f"      .{n}({copy}_{n})" for n, _ in outputs]
        lines += [f"  {module} {parameters} {copy} (", ",\n".join(connections), "  );", ""]

    # RESET IN THE FIRST CYCLE
    lines += ["  logic started_q = 1'b0;", "",
              "  always_ff @(posedge clk_i) started_q <= 1'b1;", "",
              "  always_comb begin", "    assume (started_q || !rst_ni);", ""]

    for n, _ in outputs:
        lines.append(f"    assert (gold_{n} == gate_{n});")
    for path in registers:
        lines.append(f"    assert (gold.{path} == gate.{path});")
    lines += ["  end", "", "endmodule", ""]
    return "\n".join(lines)


def prove(row, mutant, name):
    """Build the miter of the row's mutant and return the sby log and return code."""
    sby = shutil.which("sby")
    assert sby and shutil.which("yosys"), "sby or yosys is not installed"
    workdir = BUILD / name
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)

    # Gold and mutated sources, the mutated modules renamed
    filelist = REPO / "rtl" / row["unit"] / f"ywm_{row['unit']}.f"
    gold = [line.strip() for line in filelist.read_text().splitlines()
            if line.strip() and not line.startswith("+incdir+")]
    assert row["file"] in gold, f"{row['file']} is not in {filelist.name}"
    names = []
    for source in gold:
        names += re.findall(r"^module\s+(\w+)", (REPO / source).read_text(), re.MULTILINE)
    rename = re.compile(r"\b(" + "|".join(map(re.escape, names)) + r")\b")
    gate = []
    for source in gold:
        original = (REPO / source).read_text()
        if not re.search(r"^module\s", original, re.MULTILINE):
            continue
        text = apply_row(original, row) if source == row["file"] else original
        if source == row["file"]:
            assert text.split() != original.split(), f"mutant {row['id']} changes nothing"
        target = workdir / (Path(source).stem + SUFFIX + ".sv")
        target.write_text(rename.sub(lambda match: match.group(1) + SUFFIX, text))
        gate.append(target)

    ports, registers = design_facts(workdir, gold, mutant[0])
    # Enumerated inputs need a cast from the miter's plain vectors.
    header = next((REPO / s).read_text() for s in gold if f"module {mutant[0]}\n" in
                  (REPO / s).read_text())
    enums = {name: kind for kind, name in re.findall(r"input\s+(\w+_e)\s+(\w+)\s*,", header)}
    (workdir / "ywm_mutant_miter.sv").write_text(miter(ports, registers, mutant, enums))

    sources = [REPO / PACKAGE] + [REPO / s for s in gold] + gate + [workdir / "ywm_mutant_miter.sv"]
    engine = ENGINES.get(int(row["id"]), "abc scorr; pdr")
    script = SBY.format(engine=engine, include=REPO / INCLUDE,
                        sources=" ".join(str(s) for s in sources))
    (workdir / "miter.sby").write_text(script)
    result = subprocess.run([sby, "-f", "miter.sby", "-d", "run"], cwd=workdir,
                            capture_output=True, text=True, timeout=3000,
                            env={**os.environ, "TMPDIR": "/tmp"}, check=False)
    log = result.stdout + result.stderr
    (workdir / "sby.log").write_text(log)
    return log, result.returncode


@pytest.mark.parametrize("mutant_id", sorted(MUTANTS))
def test_mutant_equivalence(mutant_id):
    row = table_row(mutant_id)
    log, returncode = prove(row, MUTANTS[mutant_id], f"formal_mutant_{mutant_id}")
    assert returncode == 0, log[-4000:]
    assert "DONE (PASS, rc=0)" in log, log[-4000:]
    assert ("engine_0 (abc pdr) returned PASS" in log
            or "successful proof by k-induction" in log), log[-4000:]


def test_miter_finds_cutter_fault():
    """The miter of the cutter with the 16-beat limit of a burst reversed, which changes the
    cut, must fail."""
    old = "if (blocks < SegBytesWidth'(16)) wide_beats = 5'(blocks);"
    row = {"id": "0", "unit": "tdma", "file": "rtl/tdma/ywm_tdma_cutter.sv", "line": "0",
           "old": old, "new": old.replace(" < ", " > ", 1)}
    log, returncode = prove(row, ("ywm_tdma_cutter", ""), "formal_cutter_fault")
    assert returncode != 0, log[-4000:]
    assert "DONE (FAIL" in log, log[-4000:]
