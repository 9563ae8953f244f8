#!/usr/bin/env python3
"""Merge the coverage of a make coverage run and report it against the targets."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

import yaml
from cocotb_coverage.coverage import merge_coverage

TARGET = 90.0
TYPES = ("line", "branch")
SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", re.MULTILINE)


def verilator_figures(merged, annotate):
    """{type: (covered, total)} from verilator_coverage's own summary."""
    result = subprocess.run(
        ["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1", str(merged)],
        capture_output=True, text=True, check=True)
    figures = {kind: (int(covered), int(total))
               for kind, covered, total in SUMMARY.findall(result.stdout + result.stderr)}
    missing = [kind for kind in TYPES if kind not in figures]
    if missing:
        raise SystemExit(f"no {', '.join(missing)} figure from verilator_coverage:\n"
                         f"{result.stdout}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True)
    args = parser.parse_args()
    out = args.build / "coverage"
    out.mkdir(parents=True, exist_ok=True)

    # RTL LINES AND BRANCHES
    data = sorted((args.build / "run").rglob("coverage.dat"))
    if not data:
        raise SystemExit(f"no coverage.dat under {args.build / 'run'}")
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    failed = False
    figures = verilator_figures(merged, out / "annotated")
    for kind in TYPES:
        covered, total = figures[kind]
        if total == 0:
            raise SystemExit(f"no {kind} coverage points in {merged}")
        percent = 100.0 * covered / total
        failed |= percent < TARGET
        print(f"{kind}: {covered} of {total} points, {percent:.1f}% (target {TARGET:.0f}%)")

    # COVER POINTS
    points = sorted(str(path) for path in (args.build / "run").rglob("coverage_*.yml"))
    if not points:
        raise SystemExit("no cover point data from the top-level tests")
    merged_points = out / "cover_points.yml"
    merge_coverage(lambda message: None, str(merged_points), *points)
    database = yaml.safe_load(merged_points.read_text())
    missed = [name for name, item in sorted(database.items())
              if item.get("size") and item.get("coverage", 0) < item["size"]
              and "bins:_hits" in item]
    for name, item in sorted(database.items()):
        if "bins:_hits" in item:
            print(f"{name}: {item['coverage']} of {item['size']} bins")
    print(f"cover points with bins missed: {len(missed)}")
    failed |= bool(missed)
    print(f"{len(data)} simulation runs merged into {merged}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
