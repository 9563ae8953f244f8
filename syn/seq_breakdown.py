#!/usr/bin/env python3
"""Cells of a generic Yosys netlist of seq, by submodule and by register or RTL section."""

import argparse
import collections
import json
import re
import sys
from pathlib import Path

SECTION = re.compile(r"^\s*// ([A-Z][A-Z0-9 ,/-]*[A-Z0-9])\s*$")
SOURCE = re.compile(r"^(.*?):(\d+)\.")


def sections_of(path, cache):
    """Section label of every line, from the capitalized comment above it."""
    if path not in cache:
        labels = []
        label = "(top of file)"
        for line in Path(path).read_text().splitlines():
            match = SECTION.match(line)
            if match:
                label = match.group(1)
            labels.append(label)
        cache[path] = labels
    return cache[path]


def flop_name(cell, bit_names):
    """A flop output also carries the port and wire names it drives, so the register wins."""
    names = set()
    for bit in cell["connections"].get("Q", []):
        names.update(bit_names.get(bit, ()))
    if not names:
        return None
    return min(names, key=lambda name: (not name.endswith("_q"), -name.count("."), name))


def submodule_of(name):
    parts = name.split(".")
    return parts[0] if len(parts) > 1 and parts[0].startswith("u_") else "ywm_seq"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", default="ywm_seq")
    args = parser.parse_args()

    module = json.loads(Path(args.netlist).read_text())["modules"][args.top]

    # Registers keep their RTL names on the flop outputs.
    bit_names = collections.defaultdict(list)
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                bit_names[bit].append(name)

    submodule_cells = collections.Counter()
    submodule_flops = collections.Counter()
    registers = collections.Counter()
    logic = collections.Counter()
    muxes = collections.Counter()
    cache = {}
    unplaced = 0

    for cell in module["cells"].values():
        kind = cell["type"]
        if "DFF" in kind:
            name = flop_name(cell, bit_names)
            if name is None:
                unplaced += 1
                continue
            submodule = submodule_of(name)
            submodule_cells[submodule] += 1
            submodule_flops[submodule] += 1
            registers[(submodule, name.split(".")[-1])] += 1
            continue
        match = SOURCE.match(cell["attributes"].get("src", ""))
        if not match or not Path(match.group(1)).is_file() or Path(match.group(1)).is_absolute():
            # gates of Yosys's own mapping library or without any source line
            unplaced += 1
            continue
        path, line = match.group(1), int(match.group(2))
        stem = Path(path).stem
        submodule = {"ywm_seq_fetch": "u_fetch", "ywm_seq_opbuf": "u_opbuf",
                     "ywm_seq_issue": "u_issue"}.get(stem, stem)
        label = sections_of(path, cache)[line - 1]
        submodule_cells[submodule] += 1
        logic[(submodule, label)] += 1
        if kind in ("$_MUX_", "$_NMUX_"):
            muxes[(submodule, label)] += 1

    total = sum(submodule_cells.values())
    flops = sum(submodule_flops.values())
    print(f"{args.top}: {total + unplaced} generic cells, {flops} flops")
    if unplaced:
        print(f"of them without a register name or an RTL source line: {unplaced}")
    print()
    print(f"{'submodule':12} {'cells':>9} {'flops':>8}")
    for submodule, cells in submodule_cells.most_common():
        print(f"{submodule:12} {cells:9} {submodule_flops[submodule]:8}")

    print()
    print(f"{'submodule':12} {'register':28} {'flops':>8}")
    for (submodule, name), count in registers.most_common():
        print(f"{submodule:12} {name:28} {count:8}")

    print()
    print(f"{'submodule':12} {'logic by section':28} {'cells':>8} {'of them mux':>12}")
    for (submodule, label), count in logic.most_common():
        print(f"{submodule:12} {label:28} {count:8} {muxes[(submodule, label)]:12}")
    return 0 if total else 1


if __name__ == "__main__":
    sys.exit(main())
